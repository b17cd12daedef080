// Scheduler testbench: tile array and sequencer against the reference matcher
module tb_sched #(
    parameter RADIX = 64,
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
  localparam int NVOQ = RADIX * RADIX * NUM_CLASSES;
  localparam int NONE = -1;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Boundary wires, named as in sxb_top
  wire [PHASE_W-1:0] seq_phase;
  logic [RADIX-1:0] csr_port_en;
  logic [NUM_CLASSES*WEIGHT_W-1:0] csr_weight;
  logic [RADIX-1:0] csr_grp_members;
  wire seq_cfg_apply;
  wire seq_grp_rd;
  wire [GROUP_W-1:0] seq_grp_idx;

  logic [RADIX-1:0] voq_evt_valid;
  logic [RADIX-1:0] voq_evt_enq;
  logic [RADIX-1:0] voq_evt_len;
  logic [RADIX*PORT_W-1:0] voq_evt_out;
  logic [RADIX*CLASS_W-1:0] voq_evt_class;
  logic [RADIX*LEN_W-1:0] voq_evt_cells;

  logic [2*RADIX-1:0] voq_adm_req;
  logic [2*RADIX*CLASS_W-1:0] voq_adm_class;
  logic [2*RADIX*GROUP_W-1:0] voq_adm_group;
  logic [2*RADIX*LEN_W-1:0] voq_adm_len;
  logic [RADIX-1:0] voq_reinit_req;

  wire seq_adm_valid;
  wire [PORT_W-1:0] seq_adm_in;
  wire seq_adm_lane;
  wire [CLASS_W-1:0] seq_adm_class;
  wire [LEN_W-1:0] seq_adm_len;
  wire [RADIX-1:0] seq_adm_fanout;
  wire [PORT_CNT_W-1:0] seq_adm_cnt;
  wire seq_adm_retire;
  wire seq_adm_hold;

  logic [RADIX-1:0] egr_cred_valid;
  logic [RADIX*CRED_W-1:0] egr_cred_cnt;

  wire [RADIX-1:0] seq_row_en;
  wire [RADIX-1:0] seq_col_en;
  wire [RADIX*CRED_W-1:0] seq_col_room0;
  wire [RADIX*CRED_W-1:0] seq_col_roomn;
  wire [RADIX-1:0] seq_col_hold_valid;
  wire [RADIX-1:0] seq_col_hold_rsv;
  wire [RADIX-1:0] seq_col_hold_mc;
  wire [RADIX*PORT_W-1:0] seq_col_hold_in;
  wire [RADIX*CLASS_W-1:0] seq_col_hold_class;
  wire [RADIX*NUM_CLASSES*CLASS_W-1:0] seq_col_rank;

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
  wire [RADIX-1:0] xpt_row_acc_first;

  wire [RADIX-1:0] seq_deq_valid;
  wire [RADIX-1:0] seq_deq_mc;
  wire [RADIX*CLASS_W-1:0] seq_deq_class;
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

  // Design under test
  tb_sched_core #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(seq_phase),
      .csr_port_en(csr_port_en),
      .csr_weight(csr_weight),
      .seq_cfg_apply(seq_cfg_apply),
      .seq_grp_rd(seq_grp_rd),
      .seq_grp_idx(seq_grp_idx),
      .csr_grp_members(csr_grp_members),
      .voq_adm_req(voq_adm_req),
      .voq_adm_class(voq_adm_class),
      .voq_adm_group(voq_adm_group),
      .voq_adm_len(voq_adm_len),
      .voq_reinit_req(voq_reinit_req),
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
      .seq_adm_valid(seq_adm_valid),
      .seq_adm_in(seq_adm_in),
      .seq_adm_lane(seq_adm_lane),
      .seq_adm_class(seq_adm_class),
      .seq_adm_len(seq_adm_len),
      .seq_adm_fanout(seq_adm_fanout),
      .seq_adm_cnt(seq_adm_cnt),
      .seq_adm_retire(seq_adm_retire),
      .seq_adm_hold(seq_adm_hold),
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
      .voq_evt_valid(voq_evt_valid),
      .voq_evt_enq(voq_evt_enq),
      .voq_evt_len(voq_evt_len),
      .voq_evt_out(voq_evt_out),
      .voq_evt_class(voq_evt_class),
      .voq_evt_cells(voq_evt_cells),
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
      .xpt_row_acc_first(xpt_row_acc_first)
  );

  // Reference
  sxb_ref_matcher #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(seq_phase),
      .voq_evt_valid(voq_evt_valid),
      .voq_evt_enq(voq_evt_enq),
      .voq_evt_len(voq_evt_len),
      .voq_evt_out(voq_evt_out),
      .voq_evt_class(voq_evt_class),
      .voq_evt_cells(voq_evt_cells),
      .egr_cred_valid(egr_cred_valid),
      .egr_cred_cnt(egr_cred_cnt),
      .seq_adm_valid(seq_adm_valid),
      .seq_adm_in(seq_adm_in),
      .seq_adm_lane(seq_adm_lane),
      .seq_adm_class(seq_adm_class),
      .seq_adm_len(seq_adm_len),
      .seq_adm_fanout(seq_adm_fanout),
      .seq_adm_retire(seq_adm_retire),
      .seq_adm_hold(seq_adm_hold),
      .voq_reinit_req(voq_reinit_req),
      .seq_reinit(seq_reinit),
      .seq_flush_valid(seq_flush_valid),
      .seq_flush_port(seq_flush_port),
      .seq_walk_valid(u_sched.seq_walk_valid),
      .seq_walk_row(u_sched.seq_walk_row),
      .seq_cfg_apply(seq_cfg_apply),
      .csr_port_en(csr_port_en),
      .csr_weight(csr_weight),
      .seq_deq_valid(seq_deq_valid),
      .seq_deq_mc(seq_deq_mc),
      .seq_deq_class(seq_deq_class),
      .seq_deq_out(seq_deq_out),
      .seq_deq_cnt(seq_deq_cnt),
      .seq_xb_valid(seq_xb_valid),
      .seq_xb_src(seq_xb_src)
  );

  // Test settings
  string test_name;
  int seed;
  int run_cycles;
  int max_cycles;
  int load_pct;
  int mc_pct;
  int max_len;
  int jumbo_pct;
  int min_maximal;
  int mc_unicast_rate;
  int mc_rate;
  int mc_drain_latency;
  int mc_jumbo;
  int slow_pct;
  int oc_period;
  int reweight_cycles;
  int errors;
  int cycle;
  bit generating;

  // Traffic source per input: any output or one of a list, any class or one
  int src_rate_pct[RADIX];
  int src_class_lo[RADIX];
  int src_class_hi[RADIX];
  int src_out_lo[RADIX];
  int src_out_hi[RADIX];
  int src_len_lo[RADIX];
  int src_len_hi[RADIX];
  int src_mc_group[RADIX];
  int src_mc_class[RADIX];
  int src_mc_rate_pct[RADIX];
  int side_rate_pct[RADIX];
  int side_out[RADIX];

  // Drain of each output: cycles per cell and random latency
  int drain_period[RADIX];
  int drain_latency[RADIX];
  int busy_until[RADIX];
  int cred_due[RADIX][$];

  // Unicast queues as the buffer sees them
  int uq_len[NVOQ][$];
  int uq_sent[NVOQ];
  int uq_given[NVOQ];
  int uq_used[NVOQ];
  int uq_accepted[NVOQ];
  bit uq_wants_len[NVOQ];
  int release_q[$];
  int len_work[RADIX][$];
  int commit_fifo[RADIX][$];
  int held_cells[RADIX];

  // Multicast queues per input and class, and admitted packets per lane
  typedef struct {
    int group;
    int len;
    int fanout_cnt;
    int cells_left;
    int copies;
  } mc_pkt_t;

  mc_pkt_t mq[RADIX][NUM_CLASSES][$];
  mc_pkt_t lane_pkts[RADIX][2][$];
  int lane_class[RADIX][2];
  int lane_last[RADIX];
  bit [RADIX-1:0] group_table[256];

  // Statistics and checks
  int served_cells[RADIX];
  int served_first[RADIX];
  int served_mc_cells[RADIX];
  int served_by_class[NUM_CLASSES];
  int uc_packets_in;
  int uc_packets_out;
  int mc_packets_in;
  int mc_packets_out;
  int mc_retired;
  int committed[RADIX];
  int max_committed[RADIX];
  int deq_cell_times[RADIX];
  int first_deq_time[RADIX];
  int last_deq_time[RADIX];
  int deq_log_in[$];
  int deq_log_out[$];
  int deq_log_time[$];

  // Register block
  logic [RADIX-1:0] shadow_port_en;
  logic [NUM_CLASSES*WEIGHT_W-1:0] shadow_weight;
  bit apply_pending;

  function automatic int voq_index(int i, int o, int c);
    return (i * RADIX + o) * NC + c;
  endfunction

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  task automatic check(bit ok, string text);
    if (!ok) begin
      errors++;
      if (errors < 30) $error("tb_sched: cycle %0d: %s", cycle, text);
    end
  endtask

  // Register writes
  task automatic write_weight(int c, int w);
    shadow_weight[c*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(w);
  endtask

  task automatic apply_config();
    apply_pending = 1;
    while (apply_pending) @(posedge clk);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_port_en <= {RADIX{1'b1}};
      for (int c = 0; c < NC; c++) csr_weight[c*WEIGHT_W+:WEIGHT_W] <= 8'd1;
    end else if (seq_cfg_apply && apply_pending) begin
      csr_port_en <= shadow_port_en;
      csr_weight <= shadow_weight;
      apply_pending <= 0;
    end
  end

  // Group table read port, one cycle
  always @(posedge clk) csr_grp_members <= seq_grp_rd ? group_table[seq_grp_idx] : csr_grp_members;

  // Packet arrival at input i
  task automatic commit_unicast(int i, int o, int c, int len);
    int v;
    if (held_cells[i] + len > ING_CELLS) return;
    v = voq_index(i, o, c);
    held_cells[i] += len;
    uq_len[v].push_back(len);
    commit_fifo[i].push_back(v);
    uc_packets_in++;
  endtask

  task automatic commit_multicast(int i, int g, int c, int len);
    mc_pkt_t p;
    if (held_cells[i] + len > ING_CELLS) return;
    held_cells[i] += len;
    p.group = g;
    p.len = len;
    p.fanout_cnt = 0;
    p.cells_left = len;
    p.copies = 0;
    mq[i][c].push_back(p);
    mc_packets_in++;
  endtask

  // Lengths the tile still holds: those given, less the slots its first-cell
  // accepts have used
  function automatic bit wants_len(int v);
    int in_tile;
    in_tile = uq_given[v] - uq_used[v];
    return (in_tile < 2) && (uq_given[v] < uq_len[v].size());
  endfunction

  task automatic want_len(int i, int v);
    if (wants_len(v) && !uq_wants_len[v]) begin
      uq_wants_len[v] = 1;
      len_work[i].push_back(v);
    end
  endtask

  // Row accept reports. A unicast first cell frees a length slot, which the
  // buffer acts on one cycle after the report, as a registered unit would.
  task automatic watch_row_accepts();
    foreach (release_q[k]) want_len(release_q[k] / (RADIX * NC), release_q[k]);
    release_q.delete();
    for (int i = 0; i < RADIX; i++) begin
      int o;
      int c;
      int v;
      bit first;
      if (xpt_row_acc_valid[i] !== 1'b1) continue;
      if (xpt_row_acc_mc[i] === 1'b1) begin
        check(xpt_row_acc_first[i] !== 1'b1, $sformatf("input %0d: multicast accept marked first", i
              ));
        continue;
      end
      o = int'(xpt_row_acc_out[i*PORT_W+:PORT_W]);
      c = int'(xpt_row_acc_class[i*CLASS_W+:CLASS_W]);
      v = voq_index(i, o, c);
      if (c >= NC || uq_used[v] + (uq_accepted[v] == 0 ? 1 : 0) > uq_len[v].size()) begin
        check(0, $sformatf("accept from VOQ %0d/%0d/%0d with no packet left", i, o, c));
        continue;
      end
      first = (uq_accepted[v] == 0);
      check(xpt_row_acc_first[i] === first, $sformatf(
            "VOQ %0d/%0d/%0d: accept reported with first %b, the model expects %b",
            i,
            o,
            c,
            xpt_row_acc_first[i],
            first
            ));
      if (first) begin
        check(uq_used[v] < uq_given[v], $sformatf(
              "first cell of VOQ %0d/%0d/%0d accepted before its length", i, o, c));
        uq_used[v]++;
        release_q.push_back(v);
      end
      uq_accepted[v]++;
      if (uq_accepted[v] == uq_len[v][uq_used[v]-1]) uq_accepted[v] = 0;
    end
  endtask

  // Row events: one per row and cycle, a commit first, else a length
  task automatic drive_row_events();
    for (int i = 0; i < RADIX; i++) begin
      int v;
      int o;
      int c;
      bit enq;
      bit len;
      int cells;
      voq_evt_valid[i] = 0;
      voq_evt_enq[i] = 0;
      voq_evt_len[i] = 0;
      enq = 0;
      len = 0;
      v = NONE;
      if (commit_fifo[i].size() > 0) begin
        v = commit_fifo[i].pop_front();
        enq = 1;
        cells = uq_len[v][uq_len[v].size()-1];
        // The new packet's length goes with it when it is the next to give
        if (wants_len(v) && uq_given[v] == uq_len[v].size() - 1) begin
          len = 1;
          uq_given[v]++;
        end else if (wants_len(v) && !uq_wants_len[v]) begin
          uq_wants_len[v] = 1;
          len_work[i].push_back(v);
        end
      end else begin
        while (len_work[i].size() > 0 && !len) begin
          v = len_work[i].pop_front();
          uq_wants_len[v] = 0;
          if (wants_len(v)) begin
            len   = 1;
            cells = uq_len[v][uq_given[v]];
            uq_given[v]++;
            if (wants_len(v)) begin
              uq_wants_len[v] = 1;
              len_work[i].push_back(v);
            end
          end
        end
      end
      if (!enq && !len) continue;
      o = (v / NC) % RADIX;
      c = v % NC;
      voq_evt_valid[i] = 1;
      voq_evt_enq[i] = enq;
      voq_evt_len[i] = len;
      voq_evt_out[i*PORT_W+:PORT_W] = PORT_W'(o);
      voq_evt_class[i*CLASS_W+:CLASS_W] = CLASS_W'(c);
      voq_evt_cells[i*LEN_W+:LEN_W] = LEN_W'(cells);
    end
  endtask

  // Multicast admission requests, per lane
  task automatic drive_admission_requests();
    for (int i = 0; i < RADIX; i++) begin
      for (int l = 0; l < 2; l++) begin
        int idx;
        int c;
        idx = 2 * i + l;
        if (voq_adm_req[idx] && lane_class[i][l] != NONE) continue;
        voq_adm_req[idx] = 0;
        lane_class[i][l] = NONE;
        if (!xpt_row_adm_free[idx]) continue;
        if (l == 0) begin
          if (mq[i][0].size() > 0) lane_class[i][l] = 0;
        end else begin
          for (int d = 1; d < NC; d++) begin
            c = ((lane_last[i] - 1 + d) % (NC - 1)) + 1;
            if (lane_class[i][l] == NONE && mq[i][c].size() > 0) lane_class[i][l] = c;
          end
        end
        if (lane_class[i][l] == NONE) continue;
        c = lane_class[i][l];
        voq_adm_req[idx] = 1;
        voq_adm_class[idx*CLASS_W+:CLASS_W] = CLASS_W'(c);
        voq_adm_group[idx*GROUP_W+:GROUP_W] = GROUP_W'(mq[i][c][0].group);
        voq_adm_len[idx*LEN_W+:LEN_W] = LEN_W'(mq[i][c][0].len);
      end
    end
  endtask

  // Admission results
  task automatic watch_admissions();
    int i;
    int l;
    int c;
    mc_pkt_t p;
    if (seq_adm_valid !== 1'b1) return;
    i = int'(seq_adm_in);
    l = int'(seq_adm_lane);
    c = int'(seq_adm_class);
    check(voq_adm_req[2*i+l] && lane_class[i][l] == c, $sformatf(
          "admission of input %0d lane %0d class %0d without that request", i, l, c));
    if (mq[i][c].size() == 0) return;
    p = mq[i][c].pop_front();
    check(int'(seq_adm_len) == p.len, $sformatf(
          "admission length %0d, queued %0d", seq_adm_len, p.len));
    voq_adm_req[2*i+l] = 0;
    lane_class[i][l]   = NONE;
    if (l == 1) lane_last[i] = c;
    if (seq_adm_retire === 1'b1) begin
      check((group_table[p.group] & csr_port_en) == '0, "retired a packet with enabled members");
      held_cells[i] -= p.len;
      mc_retired++;
      mc_packets_out++;
      return;
    end
    check(seq_adm_fanout == (group_table[p.group] & csr_port_en), $sformatf(
          "admission fanout %h, group %0d has %h",
          seq_adm_fanout,
          p.group,
          group_table[p.group] & csr_port_en
          ));
    check(int'(seq_adm_cnt) == $countones(seq_adm_fanout), "seq_adm_cnt is not the fanout size");
    p.fanout_cnt = $countones(seq_adm_fanout);
    for (int o = 0; o < RADIX; o++) if (seq_adm_fanout[o]) committed[o] += p.len;
    lane_pkts[i][l].push_back(p);
  endtask

  // Egress: one credit per cell when the output has drained it
  task automatic egress_arrival(int o);
    int done;
    done = cycle + rand_range(1, drain_latency[o]);
    if (done < busy_until[o] + drain_period[o]) done = busy_until[o] + drain_period[o];
    busy_until[o] = done;
    cred_due[o].push_back(done);
  endtask

  task automatic drive_credits();
    for (int o = 0; o < RADIX; o++) begin
      int n;
      n = 0;
      while (cred_due[o].size() > 0 && cred_due[o][0] <= cycle) begin
        void'(cred_due[o].pop_front());
        n++;
      end
      egr_cred_valid[o] = (n > 0);
      egr_cred_cnt[o*CRED_W+:CRED_W] = CRED_W'(n);
      committed[o] -= n;
    end
  endtask

  // Dequeue commands, sampled once per cell time
  task automatic watch_dequeues();
    for (int i = 0; i < RADIX; i++) begin
      int o;
      int c;
      int v;
      if (seq_deq_valid[i] !== 1'b1) continue;
      c = int'(seq_deq_class[i*CLASS_W+:CLASS_W]);
      deq_cell_times[i]++;
      if (first_deq_time[i] == NONE) first_deq_time[i] = cycle / CELL_BEATS;
      last_deq_time[i] = cycle / CELL_BEATS;
      if (seq_deq_mc[i] !== 1'b1) begin
        o = int'(seq_deq_out[i*PORT_W+:PORT_W]);
        v = voq_index(i, o, c);
        deq_log_in.push_back(i);
        deq_log_out.push_back(o);
        deq_log_time.push_back(cycle / CELL_BEATS);
        if (c >= NC || uq_len[v].size() == 0) begin
          check(0, $sformatf("dequeue from empty VOQ %0d/%0d/%0d", i, o, c));
          continue;
        end
        if (uq_sent[v] == 0) begin
          committed[o] += uq_len[v][0];
          served_first[i]++;
          check(uq_given[v] > 0, $sformatf(
                "first cell of VOQ %0d/%0d/%0d before its length", i, o, c));
        end
        uq_sent[v]++;
        served_cells[i]++;
        served_by_class[c]++;
        egress_arrival(o);
        if (uq_sent[v] == uq_len[v][0]) begin
          void'(uq_len[v].pop_front());
          uq_sent[v] = 0;
          uq_given[v]--;
          uq_used[v]--;
          held_cells[i]--;
          uc_packets_out++;
        end else begin
          held_cells[i]--;
        end
      end else begin
        int l;
        int cnt;
        l   = (c == 0) ? 0 : 1;
        cnt = int'(seq_deq_cnt[i*PORT_CNT_W+:PORT_CNT_W]);
        served_mc_cells[i] += cnt;
        served_by_class[c] += cnt;
        if (lane_pkts[i][l].size() == 0) begin
          check(0, $sformatf("multicast dequeue at input %0d lane %0d with nothing admitted", i, l
                ));
          continue;
        end
        for (int o = 0; o < RADIX; o++)
        if (seq_xb_valid[o] && int'(seq_xb_src[o*PORT_W+:PORT_W]) == i) egress_arrival(o);
        lane_pkts[i][l][0].copies += cnt;
        check(lane_pkts[i][l][0].copies <= lane_pkts[i][l][0].fanout_cnt, $sformatf(
              "input %0d lane %0d sent %0d copies of a cell with fanout %0d",
              i,
              l,
              lane_pkts[i][l][0].copies,
              lane_pkts[i][l][0].fanout_cnt
              ));
        if (lane_pkts[i][l][0].copies >= lane_pkts[i][l][0].fanout_cnt) begin
          lane_pkts[i][l][0].copies = 0;
          lane_pkts[i][l][0].cells_left--;
          held_cells[i]--;
          if (lane_pkts[i][l][0].cells_left == 0) begin
            void'(lane_pkts[i][l].pop_front());
            mc_packets_out++;
          end
        end
      end
    end
    for (int o = 0; o < RADIX; o++) begin
      check(committed[o] <= EGR_CELLS, $sformatf(
            "output %0d committed %0d cells, more than its memory", o, committed[o]));
      if (committed[o] > max_committed[o]) max_committed[o] = committed[o];
    end
  endtask

  // Traffic generation
  task automatic generate_traffic();
    for (int i = 0; i < RADIX; i++) begin
      if (src_rate_pct[i] > 0 && rand_range(0, 9999) < src_rate_pct[i])
        commit_unicast(i, rand_range(src_out_lo[i], src_out_hi[i]), rand_range(
                       src_class_lo[i], src_class_hi[i]), pick_length(i));
      if (side_rate_pct[i] > 0 && rand_range(0, 9999) < side_rate_pct[i])
        commit_unicast(i, side_out[i], 0, 1);
      if (src_mc_rate_pct[i] > 0 && rand_range(0, 9999) < src_mc_rate_pct[i])
        commit_multicast(i, src_mc_group[i], src_mc_class[i], rand_range(
                         src_len_lo[i], (src_len_hi[i] < 4) ? src_len_hi[i] : 4));
    end
  endtask

  function automatic int pick_length(int i);
    if (jumbo_pct > 0 && rand_range(0, 99) < jumbo_pct) return MAX_PKT_CELLS;
    return rand_range(src_len_lo[i], src_len_hi[i]);
  endfunction

  // Boundary trace between the tiles and the sequencer
  bit trace;

  always @(negedge clk) begin
    if (rst_n && trace) begin
      for (int o = 0; o < RADIX; o++) begin
        if (seq_phase == SNAP_PHASE)
          $display(
              "dut %0d snap out %0d room0 %0d roomn %0d hold %b/%b in %0d cls %0d rank %h",
              cycle,
              o,
              seq_col_room0[o*CRED_W+:CRED_W],
              seq_col_roomn[o*CRED_W+:CRED_W],
              seq_col_hold_valid[o],
              seq_col_hold_rsv[o],
              seq_col_hold_in[o*PORT_W+:PORT_W],
              seq_col_hold_class[o*CLASS_W+:CLASS_W],
              seq_col_rank[o*NC*CLASS_W+:NC*CLASS_W]
          );
        if (xpt_col_acc_valid[o])
          $display(
              "dut %0d phase %0d accept out %0d in %0d cls %0d mc %b first %b len %0d",
              cycle,
              seq_phase,
              o,
              xpt_col_acc_in[o*PORT_W+:PORT_W],
              xpt_col_acc_class[o*CLASS_W+:CLASS_W],
              xpt_col_acc_mc[o],
              xpt_col_acc_first[o],
              xpt_col_acc_len[o*LEN_W+:LEN_W]
          );
        if (xpt_col_hold_set[o])
          $display(
              "dut %0d phase %0d hold out %0d in %0d cls %0d len %0d",
              cycle,
              seq_phase,
              o,
              xpt_col_hold_in[o*PORT_W+:PORT_W],
              xpt_col_hold_class[o*CLASS_W+:CLASS_W],
              xpt_col_hold_len[o*LEN_W+:LEN_W]
          );
      end
      for (int i = 0; i < RADIX; i++)
      if (voq_evt_valid[i])
        $display(
            "tb %0d phase %0d event in %0d out %0d cls %0d enq %b len %b cells %0d",
            cycle,
            seq_phase,
            i,
            voq_evt_out[i*PORT_W+:PORT_W],
            voq_evt_class[i*CLASS_W+:CLASS_W],
            voq_evt_enq[i],
            voq_evt_len[i],
            voq_evt_cells[i*LEN_W+:LEN_W]
        );
    end
  end

  initial trace = $test$plusargs("ref_trace");

  // Multicast holds are not visible at the boundary the model observes, so the
  // model cannot follow a run that sets one. Count them to tell such runs apart.
  int mc_holds_seen;
  logic [RADIX-1:0] mc_hold_last;

  always @(negedge clk) begin
    if (!rst_n) begin
      mc_holds_seen = 0;
      mc_hold_last  = '0;
    end else begin
      for (int o = 0; o < RADIX; o++)
      if (seq_col_hold_valid[o] && seq_col_hold_mc[o] && !mc_hold_last[o]) mc_holds_seen++;
      mc_hold_last = seq_col_hold_valid & seq_col_hold_mc;
    end
  end

  // A hold won in grant step 1 must be in the snapshot of its own round, so
  // with unicast alone no later round can win a hold at an output that has one
  int hold_collisions;

  always @(negedge clk) begin
    if (!rst_n) begin
      hold_collisions = 0;
    end else begin
      for (int o = 0; o < RADIX; o++) begin
        if (xpt_col_hold_set[o] === 1'b1 && seq_col_hold_valid[o] === 1'b1) begin
          hold_collisions++;
          if (hold_collisions <= 3)
            $display("tb_sched: cycle %0d: output %0d won a hold while it held one", cycle, o);
        end
      end
    end
  end

  // Main work, at the falling edge so that every driven signal is stable at the
  // rising edge that samples it
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (seq_phase == 1) watch_dequeues();
      watch_row_accepts();
      watch_admissions();
      if (generating) generate_traffic();
      drive_row_events();
      drive_admission_requests();
      drive_credits();
    end
  end

  function automatic bit queues_empty();
    for (int i = 0; i < RADIX; i++) begin
      if (held_cells[i] != 0) return 0;
      if (lane_pkts[i][0].size() != 0 || lane_pkts[i][1].size() != 0) return 0;
    end
    return 1;
  endfunction

  // Default traffic: uniform over outputs and classes
  task automatic setup_uniform(int rate_x100, int len_lo, int len_hi);
    for (int i = 0; i < RADIX; i++) begin
      src_rate_pct[i] = rate_x100;
      src_class_lo[i] = 0;
      src_class_hi[i] = NC - 1;
      src_out_lo[i] = 0;
      src_out_hi[i] = RADIX - 1;
      src_len_lo[i] = len_lo;
      src_len_hi[i] = len_hi;
      src_mc_rate_pct[i] = 0;
      src_mc_group[i] = 0;
      src_mc_class[i] = 0;
    end
  endtask

  task automatic quiet_all();
    for (int i = 0; i < RADIX; i++) begin
      src_rate_pct[i] = 0;
      src_mc_rate_pct[i] = 0;
      side_rate_pct[i] = 0;
      side_out[i] = 0;
    end
  endtask

  task automatic source(int i, int out_lo, int out_hi, int c_lo, int c_hi, int len_lo, int len_hi,
                        int rate_x100);
    src_rate_pct[i] = rate_x100;
    src_out_lo[i]   = out_lo;
    src_out_hi[i]   = out_hi;
    src_class_lo[i] = c_lo;
    src_class_hi[i] = c_hi;
    src_len_lo[i]   = len_lo;
    src_len_hi[i]   = len_hi;
  endtask

  task automatic run_for(int cycles);
    generating = 1;
    repeat (cycles) @(posedge clk);
    generating = 0;
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (!queues_empty() && waited < max_cycles) begin
      @(posedge clk);
      waited++;
    end
    check(queues_empty(), "queues not empty after the drain time");

    // Let the last cells leave and their credits come back
    begin
      int last;
      last = cycle;
      for (int o = 0; o < RADIX; o++) if (busy_until[o] > last) last = busy_until[o];
      while (cycle < last + 4 * CELL_BEATS) @(posedge clk);
    end
    for (int o = 0; o < RADIX; o++) begin
      check(u_ref.credit[o] == EGR_CELLS, $sformatf(
            "idle output %0d has %0d credits in the model", o, u_ref.credit[o]));
      check(committed[o] == 0, $sformatf(
            "idle output %0d still has %0d cells committed", o, committed[o]));
    end
  endtask

  // Rate in hundredths of a percent per cycle for a load in percent of line rate
  function automatic int rate_for(int load, int len_lo, int len_hi);
    return (load * 200) / ((len_lo + len_hi) * CELL_BEATS);
  endfunction

  // Directed and random tests
  task automatic test_random();
    setup_uniform(rate_for(load_pct, 1, max_len), 1, max_len);
    for (int i = 0; i < RADIX; i++) begin
      drain_period[i]  = CELL_BEATS * ((rand_range(0, 99) < slow_pct) ? 2 : 1);
      drain_latency[i] = rand_range(CELL_BEATS, 20 * CELL_BEATS);
    end
    if (mc_pct > 0) begin
      for (int g = 0; g < 4; g++) begin
        group_table[g] = '0;
        for (int o = 0; o < RADIX; o++) group_table[g][o] = (rand_range(0, 99) < 30);
      end
      group_table[3] = '0;
      for (int i = 0; i < RADIX; i++) begin
        src_mc_rate_pct[i] = (mc_pct * rate_for(load_pct, 1, max_len)) / 100;
        src_mc_group[i] = rand_range(0, 3);
        src_mc_class[i] = rand_range(0, NC - 1);
      end
    end
    if (reweight_cycles > 0) begin
      generating = 1;
      for (int n = 0; n < run_cycles; n += reweight_cycles) begin
        for (int c = 1; c < NC; c++) write_weight(c, rand_range(0, 5));
        apply_config();
        repeat (reweight_cycles) @(posedge clk);
      end
      generating = 0;
    end else begin
      run_for(run_cycles);
    end
    drain();
  endtask

  task automatic test_many_to_one();
    quiet_all();
    for (int i = 0; i < RADIX; i++) source(i, 0, 0, 1 % NC, 1 % NC, 1, 4, 200);
    run_for(run_cycles);
    for (int i = 0; i < RADIX; i++)
      check(served_cells[i] > 0, $sformatf("input %0d never served at output 0", i));
    drain();
  endtask

  task automatic test_one_to_many();
    int busy_rounds;
    quiet_all();
    source(0, 0, RADIX - 1, 0, 0, 1, 1, 5000);
    run_for(run_cycles);
    busy_rounds = last_deq_time[0] - first_deq_time[0] + 1;
    check(deq_cell_times[0] >= busy_rounds - 1, $sformatf(
          "input 0 matched in %0d of %0d cell times", deq_cell_times[0], busy_rounds));
    drain();
  endtask

  task automatic test_back_to_back();
    int span;
    quiet_all();
    for (int n = 0; n < 40; n++) commit_unicast(0, 1 % RADIX, 0, 1);
    generating = 0;
    drain();
    span = last_deq_time[0] - first_deq_time[0] + 1;
    check(span == 40 && deq_cell_times[0] == 40, $sformatf(
          "40 single-cell packets took %0d cell times", span));
  endtask

  // Hand-worked rounds: input 0 to outputs 0 and 1, inputs 1 and 2 to output 1
  task automatic test_pointers();
    int first;
    quiet_all();

    // Commit right after a snapshot so that the next one sees every VOQ
    while (seq_phase != (SNAP_PHASE + 1) % CELL_BEATS) @(negedge clk);
    for (int n = 0; n < 2; n++) begin
      commit_unicast(0, 0, 1 % NC, 1);
      commit_unicast(0, 1, 1 % NC, 1);
      commit_unicast(1, 1, 1 % NC, 1);
      commit_unicast(2, 1, 1 % NC, 1);
    end
    drain();
    for (int n = 0; n < deq_log_in.size(); n++)
      $display(
          "tb_sched: cell time %0d input %0d to output %0d",
          deq_log_time[n],
          deq_log_in[n],
          deq_log_out[n]
      );

    // Round 1: 0 to 0 (iteration 1), 1 to 1 (iteration 2). Round 2: only 0 to 1,
    // because output 1 still points at input 0. A pointer moved in iteration 2
    // would give 0 to 0 and 2 to 1 instead.
    first = deq_log_time.size() > 0 ? deq_log_time[0] : 0;
    check(deq_log_time.size() >= 3, "too few dequeues");
    if (deq_log_time.size() >= 3) begin
      check(deq_log_in[0] == 0 && deq_log_out[0] == 0 && deq_log_time[0] == first,
            "round 1 did not match input 0 to output 0");
      check(deq_log_in[1] == 1 && deq_log_out[1] == 1 && deq_log_time[1] == first,
            "round 1 did not match input 1 to output 1");
      check(deq_log_in[2] == 0 && deq_log_out[2] == 1 && deq_log_time[2] == first + 1,
            "round 2 did not match input 0 to output 1 first");
      check(deq_log_time.size() < 4 || deq_log_time[3] != first + 1,
            "round 2 matched a second pair, so a pointer moved in iteration 2");
    end
  endtask

  // K = 1 makes every first-cell grant a last-iteration grant
  task automatic test_overcommit();
    quiet_all();
    drain_period[0] = oc_period * CELL_BEATS;
    for (int i = 0; i < RADIX; i++) source(i, 0, 0, 1 % NC, NC - 1, 1, MAX_PKT_CELLS / 2, 300);

    // With several iterations, class 0 traffic to the other outputs makes the
    // inputs decline output 0's early grants, so it also grants in the last one.
    if (ITERATIONS > 1) begin
      for (int i = 1; i < RADIX; i++) begin
        side_rate_pct[i] = 1000;
        side_out[i] = i;
      end
    end
    jumbo_pct = 30;
    run_for(run_cycles);
    jumbo_pct = 0;
    check(u_ref.last_grant_blocks > 0, "no first cell was held back by a last-iteration grant");
    drain();
    check(max_committed[0] <= EGR_CELLS, "output 0 over-committed");
  endtask

  task automatic test_jumbo_hold();
    int start;
    quiet_all();
    drain_period[0] = 3 * CELL_BEATS;
    for (int i = 1; i < RADIX; i++) source(i, 0, 0, 1 % NC, 1 % NC, 1, 1, 1000);
    generating = 1;
    repeat (200 * CELL_BEATS) @(posedge clk);
    commit_unicast(0, 0, 1 % NC, MAX_PKT_CELLS);
    start = cycle;
    while (served_cells[0] < MAX_PKT_CELLS && cycle - start < max_cycles / 2) @(posedge clk);
    generating = 0;
    check(served_cells[0] == MAX_PKT_CELLS, $sformatf(
          "jumbo at a busy slow output got %0d of %0d cells", served_cells[0], MAX_PKT_CELLS));
    $display("tb_sched: jumbo served within %0d cycles", cycle - start);
    check(u_ref.holds_won > 0 && u_ref.holds_reserved > 0, "the jumbo never went through a hold");
    drain();
  endtask

  // Long packets from two inputs among single cells at a slow output, so
  // that holds are won round after round
  task automatic test_hold_round();
    quiet_all();
    drain_period[0] = 3 * CELL_BEATS;
    for (int i = 0; i < RADIX; i++) begin
      if (i < 2) source(i, 0, 0, 1 % NC, 1 % NC, MAX_PKT_CELLS / 2, MAX_PKT_CELLS, 150);
      else source(i, 0, 0, 1 % NC, 1 % NC, 1, 1, 1000);
    end
    run_for(run_cycles);
    $display("tb_sched: %0d holds won, %0d won at an output that held one", u_ref.holds_won,
             hold_collisions);
    check(u_ref.holds_won > 1, "fewer than two holds were won");
    check(hold_collisions == 0, $sformatf(
          "%0d holds were won at an output that already held one", hold_collisions));
    drain();
  endtask

  // Inputs 0 and 1 in class 1, input 2 in class 2 and input 3 in class 3, all
  // saturating output 0. Each class gets its weight's share, split evenly
  // between the inputs of class 1.
  task automatic test_class_weights();
    int total;
    int weight[4];
    int weight_sum;
    int share[4];
    quiet_all();
    if (!$value$plusargs("w1=%d", weight[1])) weight[1] = 1;
    if (!$value$plusargs("w2=%d", weight[2])) weight[2] = 1;
    if (!$value$plusargs("w3=%d", weight[3])) weight[3] = 1;
    for (int c = 1; c < 4; c++) write_weight(c, weight[c]);
    apply_config();
    weight_sum = weight[1] + weight[2] + weight[3];
    source(0, 0, 0, 1, 1, 1, 1, 2000);
    source(1, 0, 0, 1, 1, 1, 1, 2000);
    source(2, 0, 0, 2, 2, 1, 1, 2000);
    source(3, 0, 0, 3, 3, 1, 1, 2000);
    run_for(run_cycles);
    total = served_cells[0] + served_cells[1] + served_cells[2] + served_cells[3];
    $display("tb_sched: output 0 served inputs 0..3: %0d %0d %0d %0d", served_cells[0],
             served_cells[1], served_cells[2], served_cells[3]);

    // Expected cells per input, in thousandths of the total
    share[0] = 500 * weight[1] / weight_sum;
    share[1] = share[0];
    share[2] = 1000 * weight[2] / weight_sum;
    share[3] = 1000 * weight[3] / weight_sum;
    for (int i = 0; i < 4; i++)
      check(
          served_cells[i] * 1000 >= (share[i] - 30) * total &&
            served_cells[i] * 1000 <= (share[i] + 30) * total,
          $sformatf(
          "input %0d got %0d of %0d cells, expected about %0d per mille",
          i,
          served_cells[i],
          total,
          share[i]
          ));
    drain();
  endtask

  task automatic test_class0_reserve();
    int start;
    quiet_all();
    drain_period[0] = 4 * CELL_BEATS;
    for (int i = 1; i < RADIX; i++) source(i, 0, 0, 1 % NC, NC - 1, 1, 2, 1000);
    jumbo_pct  = 10;
    generating = 1;
    repeat (200 * CELL_BEATS) @(posedge clk);
    for (int n = 0; n < 8; n++) commit_unicast(0, 0, 0, 8);
    start = cycle;
    while (served_cells[0] < 64 && cycle - start < max_cycles / 2) @(posedge clk);
    generating = 0;
    jumbo_pct  = 0;
    check(served_cells[0] == 64, $sformatf("class 0 got %0d of 64 cells", served_cells[0]));
    $display("tb_sched: class 0 served within %0d cycles", cycle - start);
    check(u_ref.class0_reserve_uses > 0, "no class 0 first cell needed the reserve");
    drain();
  endtask

  // Class 0 multicast admissions while unicast jumbos are eligible at the members
  task automatic test_mc_pend();
    quiet_all();
    group_table[1] = '0;
    for (int o = 0; o < RADIX; o += 2) group_table[1][o] = 1;
    for (int i = 0; i < RADIX; i++) begin
      source(i, 0, RADIX - 1, 1 % NC, NC - 1, 1, 4, mc_unicast_rate);
      src_mc_rate_pct[i] = mc_rate;
      src_mc_group[i] = 1;
      src_mc_class[i] = 0;
      drain_period[i] = CELL_BEATS;
      drain_latency[i] = mc_drain_latency * CELL_BEATS;
    end
    jumbo_pct = mc_jumbo;
    run_for(run_cycles);
    jumbo_pct = 0;
    check(u_ref.admissions_under_pend > 0, "no admission met a pending unicast first cell");
    drain();
  endtask

  task automatic test_mc_turns();
    quiet_all();
    group_table[2] = '0;
    for (int o = 1; o < RADIX; o++) group_table[2][o] = 1;
    src_mc_rate_pct[0] = 3000;
    src_mc_group[0] = 2;
    src_mc_class[0] = 1 % NC;
    source(0, 1, 1, 2 % NC, 2 % NC, 1, 1, 1000);
    run_for(run_cycles);
    $display("tb_sched: input 0 sent %0d unicast and %0d multicast cells", served_cells[0],
             served_mc_cells[0]);
    check(served_cells[0] * 8 >= uc_packets_in, "unicast VOQ starved by the multicast stream");
    drain();
  endtask

  task automatic test_mc_class0();
    int start;
    quiet_all();
    group_table[4] = '0;
    group_table[4][1] = 1;
    group_table[4][2] = 1;
    group_table[5] = '0;
    group_table[5][3] = 1;
    for (int i = 1; i < 3; i++) source(i, i, i, 0, 0, 1, 1, 5000);
    generating = 1;
    repeat (40 * CELL_BEATS) @(posedge clk);
    commit_multicast(0, 4, 1 % NC, 2);
    repeat (40 * CELL_BEATS) @(posedge clk);
    for (int n = 0; n < 4; n++) commit_multicast(0, 5, 0, 2);
    start = cycle;
    while (served_mc_cells[0] < 8 && cycle - start < max_cycles / 2) @(posedge clk);
    check(served_mc_cells[0] >= 8, $sformatf(
          "class 0 multicast got %0d of 8 copies behind a stuck lane", served_mc_cells[0]));
    check(lane_pkts[0][1].size() > 0 || mq[0][1%NC].size() > 0,
          "the class 1 multicast packet was not stuck, so the test proves nothing");
    generating = 0;
    drain();
  endtask

  // Watchdog
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    #(64'd10 * (64'(max_cycles) * 2 + 200000));
    $error("tb_sched: watchdog after %0d cycles", cycle);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 4000;
    if (!$value$plusargs("load=%d", load_pct)) load_pct = 70;
    if (!$value$plusargs("mc=%d", mc_pct)) mc_pct = 0;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 4;
    if (!$value$plusargs("jumbo=%d", jumbo_pct)) jumbo_pct = 0;
    if (!$value$plusargs("min_maximal=%d", min_maximal)) min_maximal = 0;
    if (!$value$plusargs("mc_unicast_rate=%d", mc_unicast_rate)) mc_unicast_rate = 100;
    if (!$value$plusargs("mc_rate=%d", mc_rate)) mc_rate = 60;
    if (!$value$plusargs("mc_drain_latency=%d", mc_drain_latency)) mc_drain_latency = 20;
    if (!$value$plusargs("mc_jumbo=%d", mc_jumbo)) mc_jumbo = 10;
    if (!$value$plusargs("slow=%d", slow_pct)) slow_pct = 50;
    if (!$value$plusargs("oc_period=%d", oc_period)) oc_period = 2;
    if (!$value$plusargs("reweight=%d", reweight_cycles)) reweight_cycles = 0;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    generating = 0;
    shadow_port_en = {RADIX{1'b1}};
    for (int c = 0; c < NC; c++) shadow_weight[c*WEIGHT_W+:WEIGHT_W] = 8'd1;
    apply_pending = 0;
    voq_evt_valid = '0;
    voq_evt_enq = '0;
    voq_evt_len = '0;
    voq_evt_out = '0;
    voq_evt_class = '0;
    voq_evt_cells = '0;
    voq_adm_req = '0;
    voq_adm_class = '0;
    voq_adm_group = '0;
    voq_adm_len = '0;
    voq_reinit_req = '0;
    egr_cred_valid = '0;
    egr_cred_cnt = '0;
    csr_grp_members = '0;
    for (int g = 0; g < 256; g++) group_table[g] = '0;
    for (int n = 0; n < NVOQ; n++) begin
      uq_sent[n] = 0;
      uq_given[n] = 0;
      uq_used[n] = 0;
      uq_accepted[n] = 0;
      uq_wants_len[n] = 0;
    end
    for (int p = 0; p < RADIX; p++) begin
      held_cells[p] = 0;
      served_cells[p] = 0;
      served_first[p] = 0;
      served_mc_cells[p] = 0;
      committed[p] = 0;
      max_committed[p] = 0;
      deq_cell_times[p] = 0;
      first_deq_time[p] = NONE;
      last_deq_time[p] = NONE;
      drain_period[p] = CELL_BEATS;
      drain_latency[p] = 4 * CELL_BEATS;
      busy_until[p] = 0;
      lane_class[p][0] = NONE;
      lane_class[p][1] = NONE;
      lane_last[p] = 0;
    end
    for (int c = 0; c < NC; c++) served_by_class[c] = 0;
    uc_packets_in = 0;
    uc_packets_out = 0;
    mc_packets_in = 0;
    mc_packets_out = 0;
    mc_retired = 0;
    setup_uniform(0, 1, 1);
    quiet_all();

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4 * CELL_BEATS) @(posedge clk);

    $display("tb_sched: test %s seed %0d RADIX %0d CELL_BEATS %0d NUM_CLASSES %0d ITERATIONS %0d",
             test_name, seed, RADIX, CELL_BEATS, NUM_CLASSES, ITERATIONS);
    case (test_name)
      "random": test_random();
      "many_to_one": test_many_to_one();
      "one_to_many": test_one_to_many();
      "back_to_back": test_back_to_back();
      "pointers": test_pointers();
      "overcommit": test_overcommit();
      "jumbo_hold": test_jumbo_hold();
      "hold_round": test_hold_round();
      "class_weights": test_class_weights();
      "class0_reserve": test_class0_reserve();
      "mc_pend": test_mc_pend();
      "mc_turns": test_mc_turns();
      "mc_class0": test_mc_class0();
      default: check(0, $sformatf("unknown test %s", test_name));
    endcase

    $display("tb_sched: %0d unicast packets in, %0d out; %0d multicast in, %0d out, %0d retired",
             uc_packets_in, uc_packets_out, mc_packets_in, mc_packets_out, mc_retired);
    u_ref.report();
    if (mc_holds_seen > 0)
      $display(
          "tb_sched: %0d multicast holds were set, which the model does not see", mc_holds_seen
      );
    check(uc_packets_in == uc_packets_out, "unicast packets lost");
    check(mc_packets_in == mc_packets_out, "multicast packets lost");
    check(u_ref.mismatches == 0, $sformatf("%0d cell times differ from the model", u_ref.mismatches
          ));
    check(u_ref.checks_failed == 0, $sformatf("%0d model checks failed", u_ref.checks_failed));
    check(u_ref.cell_times > 0, "the model saw no round");
    if (min_maximal > 0)
      check(u_ref.maximal_count[ITERATIONS] * 100 >= min_maximal * u_ref.rounds_with_requests,
            $sformatf(
            "maximal after %0d iterations in %0d of %0d rounds, below %0d%%",
            ITERATIONS,
            u_ref.maximal_count[ITERATIONS],
            u_ref.rounds_with_requests,
            min_maximal
            ));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb_sched: %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
