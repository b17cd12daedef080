// Whole-subsystem testbench of sxb_top
// Memories of an input for error injection, below g_port[p] of the top
`ifndef SXB_TB_DATA_RAM
`define SXB_TB_DATA_RAM u_voq.u_read.u_data_ram
`endif
`ifndef SXB_TB_HDR_RAM
`define SXB_TB_HDR_RAM u_voq.u_read.u_hdr_ram
`endif
`ifndef SXB_TB_LINK_MEM
`define SXB_TB_LINK_MEM u_voq.u_links.link_mem
`endif
`ifndef SXB_TB_PKT_LEN_MEM
`define SXB_TB_PKT_LEN_MEM u_voq.u_queue.pkt_len_mem
`endif
`ifndef SXB_TB_PKT_NEXT_MEM
`define SXB_TB_PKT_NEXT_MEM u_voq.u_queue.pkt_next_mem
`endif
`ifndef SXB_TB_MC_REC_MEM
`define SXB_TB_MC_REC_MEM u_voq.u_mc.rec_mem
`endif
`ifndef SXB_TB_MC_NEXT_MEM
`define SXB_TB_MC_NEXT_MEM u_voq.u_mc.next_mem
`endif

module tb_top;

  parameter RADIX = 64;
  parameter DATA_W = 128;
  parameter CELL_BEATS = 8;
  parameter NUM_CLASSES = 4;
  parameter ITERATIONS = 4;
  parameter ING_CELLS = 128;
  parameter EGR_CELLS = 256;
  parameter MAX_PKT_BYTES = 9216;
  // 1 when the sequencer's pass waits for the purge at every output
  parameter REF_PURGE_WAIT = 1;

  localparam BEAT_BYTES = DATA_W / 8;
  localparam CELL_BYTES = CELL_BEATS * BEAT_BYTES;
  localparam MAX_PKT_CELLS = (MAX_PKT_BYTES + CELL_BYTES - 1) / CELL_BYTES;
  localparam CRED_W = $clog2(EGR_CELLS + 1);
  localparam HDR_W = 42;
  localparam HDR_SRC_W = 8;
  localparam PORT_WORDS = (RADIX + 31) / 32;
  localparam bit DEFAULTS = RADIX == 64 && DATA_W == 128 && CELL_BEATS == 8 && NUM_CLASSES == 4
      && ITERATIONS == 4 && ING_CELLS == 128 && EGR_CELLS == 256 && MAX_PKT_BYTES == 9216;

  // Register map
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CONFIG0 = 16'h0004;
  localparam logic [15:0] REG_CONFIG1 = 16'h0008;
  localparam logic [15:0] REG_CONFIG2 = 16'h000C;
  localparam logic [15:0] REG_CTRL = 16'h0010;
  localparam logic [15:0] REG_STATUS = 16'h0014;
  localparam logic [15:0] REG_IRQ_RAW = 16'h0020;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0028;
  localparam logic [15:0] REG_GRP_INDEX = 16'h0030;
  localparam logic [15:0] REG_GRP_CTRL = 16'h0034;
  localparam logic [15:0] REG_GRP_DATA0 = 16'h0040;
  localparam logic [15:0] REG_PORT_EN0 = 16'h0080;
  localparam logic [15:0] REG_PORT_EN_ACTIVE0 = 16'h0090;
  localparam logic [15:0] REG_FLUSH_DONE0 = 16'h00A0;
  localparam logic [15:0] REG_WEIGHT0 = 16'h00C0;
  localparam logic [15:0] REG_THRESH0 = 16'h00E0;
  localparam logic [15:0] REG_ECC_CORR_LOG = 16'h0100;
  localparam logic [15:0] REG_ECC_UNCORR_LOG = 16'h0104;
  localparam logic [15:0] REG_DROP_LOG = 16'h0108;
  localparam logic [15:0] REG_STATS = 16'h1000;
  localparam logic [31:0] ID_VALUE = 32'h5842_0100;
  localparam IRQ_DROP = 3;
  localparam IRQ_FLUSH_DONE = 4;

  // Drop codes, as the counter index
  localparam RSN_RUNT = 2;
  localparam RSN_GIANT = 3;
  localparam RSN_KEEP = 4;
  localparam RSN_DEST = 5;
  localparam RSN_CLASS = 6;
  localparam RSN_THRESH = 7;
  localparam RSN_NOBUF = 8;
  localparam RSN_DISABLED = 9;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Top ports
  wire [RADIX-1:0] s_axis_tvalid;
  wire [RADIX-1:0] s_axis_tready;
  wire [RADIX*DATA_W-1:0] s_axis_tdata;
  wire [RADIX*DATA_W/8-1:0] s_axis_tkeep;
  wire [RADIX-1:0] s_axis_tlast;
  wire [RADIX*9-1:0] s_axis_tdest;
  wire [RADIX*3-1:0] s_axis_tuser;
  wire [RADIX-1:0] m_axis_tvalid;
  wire [RADIX-1:0] m_axis_tready;
  wire [RADIX*DATA_W-1:0] m_axis_tdata;
  wire [RADIX*DATA_W/8-1:0] m_axis_tkeep;
  wire [RADIX-1:0] m_axis_tlast;
  wire [RADIX*8-1:0] m_axis_tdest;
  wire [RADIX*4-1:0] m_axis_tuser;
  wire psel;
  wire penable;
  wire pwrite;
  wire [15:0] paddr;
  wire [31:0] pwdata;
  wire [3:0] pstrb;
  wire [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  sxb_top #(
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
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tdest(s_axis_tdest),
      .s_axis_tuser(s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tdest(m_axis_tdest),
      .m_axis_tuser(m_axis_tuser),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // Packet descriptors on their way to the sources
  typedef struct packed {
    logic [31:0] id;
    logic [31:0] bytes;
    logic [31:0] dest;
    logic [31:0] cls;
    logic [31:0] keep_fault;
    logic [31:0] gap;
  } desc_t;

  // Memories for error injection, numbered as ECC_MEM in the logs up to the
  // multicast records. The two extra ones are logged with their neighbours.
  localparam MEM_DATA = 0;
  localparam MEM_LINK = 1;
  localparam MEM_HDR = 2;
  localparam MEM_PKT_NEXT = 3;
  localparam MEM_MC_REC = 4;
  localparam MEM_MC_NEXT = 5;
  localparam MEM_PKT_LEN = 6;

  function automatic int ecc_mem_code(input int mem);
    if (mem == MEM_MC_NEXT) return MEM_MC_REC;
    if (mem == MEM_PKT_LEN) return MEM_PKT_NEXT;
    return mem;
  endfunction

  desc_t feed_q[RADIX][$];
  event inject_ev;
  event mem_inject_ev;
  // Header bits flipped by a header injection
  int mem_inject_bit_a = 1;
  int mem_inject_bit_b = 2;
  int mem_inject_mem;
  int mem_inject_port;
  int mem_inject_addr;
  bit mem_inject_double;
  int inject_port;
  int inject_addr;
  bit inject_double;
  int src_backlog[RADIX];
  int sink_ready[RADIX];
  int sink_errors[RADIX];
  int seed;

  // Ports: source, sink and descriptor feed
  for (genvar p = 0; p < RADIX; p++) begin : g_port
    sxb_axis_source #(
        .DATA_W(DATA_W)
    ) u_src (
        .clk(clk),
        .rst_n(rst_n),
        .tvalid(s_axis_tvalid[p]),
        .tready(s_axis_tready[p]),
        .tdata(s_axis_tdata[p*DATA_W+:DATA_W]),
        .tkeep(s_axis_tkeep[p*BEAT_BYTES+:BEAT_BYTES]),
        .tlast(s_axis_tlast[p]),
        .tdest(s_axis_tdest[p*9+:9]),
        .tuser(s_axis_tuser[p*3+:3])
    );

    sxb_axis_sink #(
        .DATA_W(DATA_W)
    ) u_snk (
        .clk(clk),
        .rst_n(rst_n),
        .tvalid(m_axis_tvalid[p]),
        .tready(m_axis_tready[p]),
        .tdata(m_axis_tdata[p*DATA_W+:DATA_W]),
        .tkeep(m_axis_tkeep[p*BEAT_BYTES+:BEAT_BYTES]),
        .tlast(m_axis_tlast[p]),
        .tdest(m_axis_tdest[p*8+:8]),
        .tuser(m_axis_tuser[p*4+:4])
    );

    initial begin
      #1;
      u_src.configure(seed * 131 + p, 0);
      u_snk.configure(seed, 100, p);
    end

    // Descriptors move on the falling edge, so a push is seen at the next rise
    always @(negedge clk) begin
      while (feed_q[p].size() != 0) begin
        desc_t d;
        d = feed_q[p].pop_front();
        u_src.push(d.id, d.bytes, d.dest, d.cls, $signed(d.keep_fault), d.gap);
      end
      src_backlog[p] = u_src.pending();
      u_snk.set_ready(sink_ready[p]);
      sink_errors[p] = u_snk.errors;
    end

    always @(negedge rst_n) begin
      feed_q[p].delete();
      u_src.drop_all();
    end

    // Memory error injection into this input's data memory. The path is not
    // part of the specification, so it is a macro that a changed build can set.
    always @(inject_ev) begin
      if (inject_port == p) begin
        u_dut.g_port[p].`SXB_TB_DATA_RAM.u_inject.inject(inject_addr, 5, 6, inject_double);
      end
    end

    // The flop arrays are written directly, a wrapper takes the flip
    // through its helper
    always @(mem_inject_ev) begin
      if (mem_inject_port == p) begin
        case (mem_inject_mem)
          MEM_LINK: begin
            u_dut.g_port[p].`SXB_TB_LINK_MEM[mem_inject_addr][1] ^= 1'b1;
            if (mem_inject_double) u_dut.g_port[p].`SXB_TB_LINK_MEM[mem_inject_addr][2] ^= 1'b1;
          end
          MEM_HDR:
          u_dut.g_port[p].`SXB_TB_HDR_RAM.u_inject.inject(mem_inject_addr, mem_inject_bit_a,
                                                          mem_inject_bit_b, mem_inject_double);
          MEM_PKT_NEXT: begin
            u_dut.g_port[p].`SXB_TB_PKT_NEXT_MEM[mem_inject_addr][1] ^= 1'b1;
            if (mem_inject_double) u_dut.g_port[p].`SXB_TB_PKT_NEXT_MEM[mem_inject_addr][2] ^= 1'b1;
          end
          MEM_PKT_LEN: begin
            u_dut.g_port[p].`SXB_TB_PKT_LEN_MEM[mem_inject_addr][1] ^= 1'b1;
            if (mem_inject_double) u_dut.g_port[p].`SXB_TB_PKT_LEN_MEM[mem_inject_addr][2] ^= 1'b1;
          end
          MEM_MC_REC: begin
            u_dut.g_port[p].`SXB_TB_MC_REC_MEM[mem_inject_addr][1] ^= 1'b1;
            if (mem_inject_double) u_dut.g_port[p].`SXB_TB_MC_REC_MEM[mem_inject_addr][2] ^= 1'b1;
          end
          MEM_MC_NEXT: begin
            u_dut.g_port[p].`SXB_TB_MC_NEXT_MEM[mem_inject_addr][1] ^= 1'b1;
            if (mem_inject_double) u_dut.g_port[p].`SXB_TB_MC_NEXT_MEM[mem_inject_addr][2] ^= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // APB master
  sxb_apb_master u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // Packet scoreboard
  sxb_ref_scoreboard #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_sb (
      .clk(clk),
      .rst_n(rst_n),
      .s_tvalid(s_axis_tvalid),
      .s_tready(s_axis_tready),
      .s_tdata(s_axis_tdata),
      .s_tkeep(s_axis_tkeep),
      .s_tlast(s_axis_tlast),
      .s_tdest(s_axis_tdest),
      .s_tuser(s_axis_tuser),
      .m_tvalid(m_axis_tvalid),
      .m_tready(m_axis_tready),
      .m_tdata(m_axis_tdata),
      .m_tkeep(m_axis_tkeep),
      .m_tlast(m_axis_tlast),
      .m_tdest(m_axis_tdest),
      .m_tuser(m_axis_tuser),
      .ing_rx_pkt(u_dut.ing_rx_pkt),
      .ing_drop(u_dut.ing_drop),
      .ing_drop_rsn(u_dut.ing_drop_rsn),
      .seq_phase(u_dut.seq_phase),
      .csr_port_en(u_dut.csr_port_en),
      .seq_deq_valid(u_dut.seq_deq_valid),
      .seq_deq_mc(u_dut.seq_deq_mc),
      .seq_deq_class(u_dut.seq_deq_class),
      .seq_deq_out(u_dut.seq_deq_out),
      .seq_xb_valid(u_dut.seq_xb_valid),
      .seq_xb_src(u_dut.seq_xb_src),
      .voq_reinit_req(u_dut.voq_reinit_req),
      .seq_reinit(u_dut.seq_reinit),
      .seq_flush_valid(u_dut.seq_flush_valid),
      .seq_flush_port(u_dut.seq_flush_port),
      .seq_adm_valid(u_dut.seq_adm_valid),
      .seq_adm_in(u_dut.seq_adm_in),
      .seq_adm_class(u_dut.seq_adm_class),
      .seq_adm_fanout(u_dut.seq_adm_fanout),
      .seq_adm_retire(u_dut.seq_adm_retire)
  );

`ifdef SXB_REF_MATCHER
  // Cell-time matcher, following the scheduler boundary inside the top
  sxb_ref_matcher #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES),
      .PURGE_WAIT(REF_PURGE_WAIT)
  ) u_matcher (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(u_dut.seq_phase),
      .voq_evt_valid(u_dut.voq_evt_valid),
      .voq_evt_enq(u_dut.voq_evt_enq),
      .voq_evt_len(u_dut.voq_evt_len),
      .voq_evt_out(u_dut.voq_evt_out),
      .voq_evt_class(u_dut.voq_evt_class),
      .voq_evt_cells(u_dut.voq_evt_cells),
      .egr_cred_valid(u_dut.egr_cred_valid),
      .egr_cred_cnt(u_dut.egr_cred_cnt),
      .seq_adm_valid(u_dut.seq_adm_valid),
      .seq_adm_in(u_dut.seq_adm_in),
      .seq_adm_lane(u_dut.seq_adm_lane),
      .seq_adm_class(u_dut.seq_adm_class),
      .seq_adm_len(u_dut.seq_adm_len),
      .seq_adm_fanout(u_dut.seq_adm_fanout),
      .seq_adm_retire(u_dut.seq_adm_retire),
      .seq_adm_hold(u_dut.seq_adm_hold),
      .voq_reinit_req(u_dut.voq_reinit_req),
      .seq_reinit(u_dut.seq_reinit),
      .seq_flush_valid(u_dut.seq_flush_valid),
      .seq_flush_port(u_dut.seq_flush_port),
      .seq_walk_valid(u_dut.seq_walk_valid),
      .seq_walk_row(u_dut.seq_walk_row),
      .egr_flush_busy(u_dut.egr_flush_busy),
      .seq_flush_done(u_dut.seq_flush_done),
      .seq_cfg_apply(u_dut.seq_cfg_apply),
      .csr_port_en(u_dut.csr_port_en),
      .csr_weight(u_dut.csr_weight),
      .seq_deq_valid(u_dut.seq_deq_valid),
      .seq_deq_mc(u_dut.seq_deq_mc),
      .seq_deq_class(u_dut.seq_deq_class),
      .seq_deq_out(u_dut.seq_deq_out),
      .seq_deq_cnt(u_dut.seq_deq_cnt),
      .seq_xb_valid(u_dut.seq_xb_valid),
      .seq_xb_src(u_dut.seq_xb_src)
  );
`endif

  // Test state
  string test_name;
  int errors = 0;
  int max_cycles;
  int packet_id = 0;
  bit stop_traffic = 0;
  int generators_running = 0;
  logic [RADIX-1:0] active_en;
  bit in_packet_out0 = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR: tb: cycle %0d: %s", cycle, text);
  endtask

  function automatic int urand_range(input int low, input int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Registers

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    u_apb.read(addr, data, err);
    if (err) fail($sformatf("read of 0x%04h ended with PSLVERR", addr));
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    bit err;
    u_apb.write(addr, data, err);
    if (err) fail($sformatf("write of 0x%04h ended with PSLVERR", addr));
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input string name);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected) begin
      fail($sformatf("%s (0x%04h) reads 0x%08h, expected 0x%08h", name, addr, data, expected));
    end
  endtask

  task automatic apply_config();
    logic [31:0] status;
    int polls;
    reg_write(REG_CTRL, 32'h1);
    polls = 0;
    do begin
      reg_read(REG_STATUS, status);
      polls++;
    end while (status[0] && polls < 64);
    if (status[0]) fail("APPLY_PENDING did not clear");
  endtask

  task automatic set_port_enables(input logic [RADIX-1:0] enables);
    logic [PORT_WORDS*32-1:0] words;
    words = '0;
    words[RADIX-1:0] = enables;
    for (int k = 0; k < PORT_WORDS; k++) reg_write(REG_PORT_EN0 + 4 * k, words[k*32+:32]);
    apply_config();
    active_en = enables;
    u_sb.set_port_en(enables);
  endtask

  task automatic set_thresholds(input int cls, input int cells);
    reg_write(REG_THRESH0 + 4 * cls, cells);
    apply_config();
    u_sb.set_thresh(cls, cells);
  endtask

  task automatic wait_group_idle();
    logic [31:0] ctrl;
    int polls;
    polls = 0;
    do begin
      reg_read(REG_GRP_CTRL, ctrl);
      polls++;
    end while (ctrl[31] && polls < 64);
    if (ctrl[31]) fail("GRP_CTRL.BUSY did not clear");
  endtask

  task automatic write_group(input int group, input logic [RADIX-1:0] members);
    logic [127:0] words;
    words = '0;
    words[RADIX-1:0] = members;
    reg_write(REG_GRP_INDEX, group);
    for (int k = 0; k < 4; k++) reg_write(REG_GRP_DATA0 + 4 * k, words[k*32+:32]);
    reg_write(REG_GRP_CTRL, 32'h1);
    wait_group_idle();
    u_sb.set_group(group, members);
  endtask

  // Traffic

  task automatic send(input int port, input int bytes, input int dest, input int cls,
                      input int keep_fault = -1, input int gap = 0);
    desc_t d;
    d.id = packet_id++;
    d.bytes = bytes;
    d.dest = dest;
    d.cls = cls;
    d.keep_fault = keep_fault;
    d.gap = gap;
    feed_q[port].push_back(d);
  endtask

  function automatic int random_size();
    int pick;
    pick = $urandom % 100;
    if (pick < 35) return urand_range(64, CELL_BYTES > 64 ? CELL_BYTES : 64);
    if (pick < 65) return urand_range(64, 4 * CELL_BYTES);
    if (pick < 85)
      return urand_range(64, 16 * CELL_BYTES < MAX_PKT_BYTES ? 16 * CELL_BYTES : MAX_PKT_BYTES);
    if (pick < 95) return urand_range(64, MAX_PKT_BYTES);
    return urand_range(MAX_PKT_BYTES - CELL_BYTES, MAX_PKT_BYTES);
  endfunction

  function automatic int random_dest();
    int d;
    do d = $urandom % RADIX; while (!active_en[d]);
    return d;
  endfunction

  int bad_pct = 0;
  int mc_pct = 0;
  int mc_groups = 0;
  int min_gap = 0;
  int max_gap = 0;

  // Mixed traffic at one input, with a share of malformed packets
  task automatic gen_random(input int port, input int packets);
    generators_running++;
    for (int k = 0; k < packets && !stop_traffic; k++) begin
      int bytes;
      int dest;
      int cls;
      int fault;
      while (src_backlog[port] + feed_q[port].size() >= 2 && !stop_traffic) @(posedge clk);
      if (stop_traffic) break;
      bytes = random_size();
      dest  = random_dest();
      cls   = $urandom % NUM_CLASSES;
      fault = -1;
      if (mc_pct != 0 && ($urandom % 100) < mc_pct) dest = 256 + 1 + $urandom % mc_groups;
      if (bad_pct != 0 && ($urandom % 100) < bad_pct) begin
        case ($urandom % 5)
          0: bytes = urand_range(1, 63);
          1: bytes = urand_range(MAX_PKT_BYTES + 1, MAX_PKT_BYTES + 2 * CELL_BYTES);
          2: fault = $urandom % ((bytes + BEAT_BYTES - 1) / BEAT_BYTES);
          3: if (RADIX < 256) dest = urand_range(RADIX, 255);
          default: if (NUM_CLASSES < 8) cls = urand_range(NUM_CLASSES, 7);
        endcase
      end
      send(port, bytes, dest, cls, fault, urand_range(min_gap, max_gap));
    end
    generators_running--;
  endtask

  task automatic start_random(input int packets);
    for (int p = 0; p < RADIX; p++) begin
      automatic int port = p;
      fork
        gen_random(port, packets);
      join_none
    end
    #1;
  endtask

  task automatic wait_generators();
    while (generators_running != 0) @(posedge clk);
  endtask

  function automatic bit sources_idle();
    for (int p = 0; p < RADIX; p++) begin
      if (src_backlog[p] != 0 || feed_q[p].size() != 0) return 0;
    end
    return 1;
  endfunction

  // Wait until every source is empty and the scoreboard expects nothing more
  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while ((!sources_idle() || u_sb.outstanding() != 0) && waited < limit) begin
      repeat (CELL_BEATS) @(posedge clk);
      waited += CELL_BEATS;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "traffic did not drain in %0d cycles, %0d packets outstanding", limit, u_sb.outstanding()
           ));
    end
    repeat (8 * CELL_BEATS) @(posedge clk);
  endtask

  // Common end checks

  task automatic check_credits();
    for (int o = 0; o < RADIX; o++) begin
      logic [CRED_W-1:0] room;
      room = u_dut.seq_col_room0[o*CRED_W+:CRED_W];
      if (active_en[o] && room !== EGR_CELLS) begin
        fail($sformatf("output %0d: room0 is %0d at idle, expected %0d", o, room, EGR_CELLS));
      end
      if (u_dut.seq_col_hold_valid[o] !== 1'b0) fail($sformatf("output %0d: hold left at idle", o));
    end
  endtask

`ifdef SXB_REF_MATCHER
  // The matcher's own credits must also be back to EGR_CELLS
  task automatic check_matcher_idle();
    for (int o = 0; o < RADIX; o++) begin
      if (active_en[o] && u_matcher.credit_of(o) != EGR_CELLS) begin
        fail($sformatf(
             "output %0d: the matcher holds %0d credits at idle", o, u_matcher.credit_of(o)));
      end
    end
  endtask
`endif

  // Poll FLUSH_DONE of one port for a while
  task automatic wait_flush_done(input int port, output bit done);
    logic [31:0] data;
    int polls;
    polls = 0;
    done  = 0;
    while (!done && polls < 200) begin
      reg_read(REG_FLUSH_DONE0 + 4 * (port / 32), data);
      done = data[port%32];
      polls++;
      repeat (CELL_BEATS) @(posedge clk);
    end
  endtask

  // Counters of every port up to RADIX 16, else of the first and last four,
  // because each read costs an APB access and large builds simulate slowly
  task automatic check_stats();
    int mismatches;
    int ports[$];
    mismatches = 0;
    for (int p = 0; p < RADIX; p++) begin
      if (RADIX <= 16 || p < 4 || p >= RADIX - 4) ports.push_back(p);
    end
    foreach (ports[n]) begin
      int p;
      p = ports[n];
      for (int k = 0; k < 16; k++) begin
        logic [31:0] data;
        longint low;
        longint high;
        u_sb.counter_range(p, k, low, high);
        reg_read(REG_STATS + 16'h40 * p + 4 * k, data);
        if ($isunknown(data) || data < low || data > high) begin
          mismatches++;
          if (mismatches <= 10) begin
            if (low == high)
              fail($sformatf(
                   "port %0d counter %0d reads %0d, the scoreboard counts %0d", p, k, data, low));
            else
              fail($sformatf(
                   "port %0d counter %0d reads %0d, the scoreboard allows %0d to %0d",
                   p,
                   k,
                   data,
                   low,
                   high
                   ));
          end
        end
      end
    end
    if (mismatches > 10) fail($sformatf("%0d statistics counters differ", mismatches));
  endtask

  // Identity and configuration words, read in every test
  task automatic check_identity();
    reg_expect(REG_ID, ID_VALUE, "ID");
    reg_expect(
        REG_CONFIG0,
        RADIX | (NUM_CLASSES << 8) | (ITERATIONS << 12) | (CELL_BEATS << 16) | ((DATA_W / 8) << 24),
        "CONFIG0");
    reg_expect(REG_CONFIG1, ING_CELLS | (EGR_CELLS << 16), "CONFIG1");
    reg_expect(REG_CONFIG2, (MAX_PKT_BYTES & 32'hffff) | (MAX_PKT_CELLS << 16), "CONFIG2");
  endtask

  task automatic finish_test(input bit with_stats = 1);
    int sink_total;
    u_sb.final_check();
    check_credits();
    if (with_stats) begin
      check_identity();
      check_stats();
    end
    sink_total = 0;
    for (int p = 0; p < RADIX; p++) sink_total += sink_errors[p];
    errors += sink_total + u_sb.errors + u_apb.errors;
`ifdef SXB_REF_MATCHER
    check_matcher_idle();
    for (int p = 0; p < RADIX; p++) begin
      if (u_matcher.flush_cells[p] != u_sb.column_flush_cells[p]) begin
        fail($sformatf(
             "input %0d: the matcher flushed %0d queued cells, the scoreboard %0d",
             p,
             u_matcher.flush_cells[p],
             u_sb.column_flush_cells[p]
             ));
      end
    end
    errors += u_matcher.mismatches + u_matcher.checks_failed;
`endif
    $display("tb: %0d multicast admissions, %0d of them retirements", admissions, retirements);
    $display("tb: test %s seed %0d, %0d cycles, %0d errors (scoreboard %0d, sinks %0d, apb %0d)",
             test_name, seed, cycle, errors, u_sb.errors, sink_total, u_apb.errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("tb: %0d errors", errors);
    end
    $finish;
  endtask

  // Reset

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    active_en = '1;
  endtask

  // Watchdog
  initial begin
    wait (max_cycles > 0);
    while (cycle < max_cycles) @(posedge clk);
    $display("TEST FAILED");
    $error("tb: watchdog at cycle %0d, test %s did not finish", cycle, test_name);
    $finish;
  end

  // Tests

  // Random mixed traffic, optionally with backpressure and malformed packets
  task automatic test_random();
    int packets;
    int ready;
    if (!$value$plusargs("pkts=%d", packets)) packets = 40;
    if (!$value$plusargs("ready=%d", ready)) ready = -1;
    if (!$value$plusargs("bad=%d", bad_pct)) bad_pct = 5;
    if (!$value$plusargs("min_gap=%d", min_gap)) min_gap = 8;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 3 * CELL_BEATS;
    max_cycles = packets * (MAX_PKT_BYTES / BEAT_BYTES) * 4 + 200000;
    for (int p = 0; p < RADIX; p++) sink_ready[p] = ready < 0 ? urand_range(30, 100) : ready;
    start_random(packets);
    wait_generators();
    drain(max_cycles / 2);
    for (int p = 0; p < RADIX; p++) sink_ready[p] = 100;
    finish_test();
  endtask

  // Every ingress drop reason, packet by packet, with room proven otherwise
  task automatic test_drops();
    int in;
    int out;
    int big;
    max_cycles = 400000;
    in = 1;
    out = 2;
    big = MAX_PKT_BYTES;

    // Reasons the model knows exactly
    send(in, 40, out, 0, -1, 16);
    send(in, 63, out, 0, -1, 16);
    send(in, 64, out, 0, -1, 16);
    send(in, MAX_PKT_BYTES + 1, out, 0, -1, 16);
    send(in, MAX_PKT_BYTES, out, 0, -1, 16);
    send(in, 3 * BEAT_BYTES, out, 0, 0, 16);
    send(in, 3 * BEAT_BYTES + 5, out, 0, 3, 16);
    send(in, 300, out, 0, 2, 16);
    if (RADIX < 256) send(in, 200, RADIX, 0, -1, 16);
    send(in, 200, 255, 0, -1, 16);
    send(in, 200, 256 + 7, 0, -1, 16);
    if (NUM_CLASSES < 8) send(in, 200, out, NUM_CLASSES, -1, 16);
    send(in, 200, out, 7, -1, 16);
    send(in, 40, RADIX + 3, 0, -1, 16);
    drain(100000);

    // Threshold: a packet of more cells than its class may hold
    if (NUM_CLASSES > 1) begin
      set_thresholds(NUM_CLASSES - 1, 2);
      send(in, 3 * CELL_BYTES, out, NUM_CLASSES - 1, -1, 16);
      send(in, 2 * CELL_BYTES, out, NUM_CLASSES - 1, -1, 16);
      send(in, 3 * CELL_BYTES, out, 0, -1, 16);
      drain(100000);
      set_thresholds(NUM_CLASSES - 1, ING_CELLS);
    end

    // Disabled input and disabled destination
    if (RADIX > 4) begin
      logic [RADIX-1:0] enables;
      enables = '1;
      enables[RADIX-1] = 1'b0;
      set_port_enables(enables);
      send(RADIX - 1, 200, out, 0, -1, 16);
      send(in, 200, RADIX - 1, 0, -1, 16);
      send(in, 200, out, 0, -1, 16);
      drain(100000);
      set_port_enables('1);
    end

    // No buffer: a stalled output fills the input buffer. Two classes share
    // it, because one class alone would reach its threshold first.
    sink_ready[out] = 0;
    for (int k = 0; k < 2 * (ING_CELLS + EGR_CELLS) / MAX_PKT_CELLS + 4; k++) begin
      send(in, MAX_PKT_BYTES, out, k % 2 % NUM_CLASSES, -1, 16);
    end
    while (!sources_idle()) @(posedge clk);
    repeat (200) @(posedge clk);
    sink_ready[out] = 100;
    drain(200000);
    if (NUM_CLASSES > 1 && u_sb.drop_cnt[in][RSN_NOBUF] == 0) begin
      fail("no NOBUF drop behind a stalled output");
    end
    finish_test();
  endtask

  // Zero-load latency of a 64-byte packet, first ingress beat to first egress beat
  task automatic test_latency();
    longint worst;
    int packets;
    max_cycles = 100000;
    worst = 0;
    if (!$value$plusargs("pkts=%d", packets)) packets = 2 * CELL_BEATS;
    for (int k = 0; k < packets; k++) begin
      send(k % RADIX, 64, (k + 1 + k / RADIX) % RADIX, k % NUM_CLASSES, -1, k % CELL_BEATS);
      drain(5000);
      $display("tb: latency of packet %0d: %0d cycles", k, u_sb.last_latency);
      if (u_sb.last_latency > worst) worst = u_sb.last_latency;
      repeat (50 + k) @(posedge clk);
    end
    $display("tb: zero-load latency of a 64-byte packet: worst %0d cycles", worst);
    if (DEFAULTS && worst > 56) fail($sformatf("zero-load latency %0d cycles, above 56", worst));
    finish_test();
  endtask

  // Uniform Bernoulli single-cell traffic, measured after a warm-up
  int offered[RADIX];
  bit measuring = 0;

  task automatic test_throughput();
    int warm;
    int window;
    int load;
    int tx_start[RADIX];
    int tx_end[RADIX];
    int drops_start;
    int drops_end;
    real worst;
    if (!$value$plusargs("warm=%d", warm)) warm = 2000;
    if (!$value$plusargs("window=%d", window)) window = 20000;
    if (!$value$plusargs("load=%d", load)) load = 90;
    max_cycles = (warm + window) * CELL_BEATS + 60000;
    for (int o = 0; o < RADIX; o++) offered[o] = 0;
    drops_start = 0;
    for (int t = 0; t < warm + window; t++) begin
      if (t == warm) begin
        measuring = 1;
        for (int o = 0; o < RADIX; o++) tx_start[o] = u_sb.tx_pkts[o];
`ifdef SXB_REF_MATCHER
        u_matcher.quality_start();
`endif
      end
      for (int p = 0; p < RADIX; p++) begin
        if (($urandom % 1000) < load * 10) begin
          int dest;
          dest = $urandom % RADIX;
          send(p, CELL_BYTES, dest, 0, -1, 0);
          if (measuring) offered[dest]++;
        end
      end
      repeat (CELL_BEATS) @(posedge clk);
    end
    for (int o = 0; o < RADIX; o++) tx_end[o] = u_sb.tx_pkts[o];
    measuring = 0;
`ifdef SXB_REF_MATCHER
    u_matcher.quality_stop();
`endif
    drain(20000);
    worst = 2.0;
    for (int o = 0; o < RADIX; o++) begin
      real ratio;
      ratio = offered[o] == 0 ? 1.0 : real'(tx_end[o] - tx_start[o]) / real'(offered[o]);
      $display(
          "tb: output %0d offered %0d delivered %0d ratio %0.4f rate %0.4f cells per cell time", o,
          offered[o], tx_end[o] - tx_start[o], ratio,
          real'(tx_end[o] - tx_start[o]) / real'(window));
      if (ratio < worst) worst = ratio;
      if (ratio < 89.5 / 90.0)
        fail($sformatf("output %0d delivered %0.4f of its offered load", o, ratio));
    end
    $display("tb: throughput at %0d%% load: worst output delivered %0.4f of its offered cells",
             load, worst);
    for (int p = 0; p < RADIX; p++) begin
      for (int r = 2; r < 10; r++) drops_end += u_sb.drop_cnt[p][r];
    end
    if (drops_end != 0) fail($sformatf("%0d drops under the throughput load", drops_end));
`ifdef SXB_REF_MATCHER
    begin
      real share[ITERATIONS+1];
      $display("tb: matching quality over %0d measured cell times, %0d with requests",
               u_matcher.cell_times, u_matcher.rounds_with_requests);
      if (u_matcher.cell_times != window) begin
        fail($sformatf(
             "the matcher measured %0d cell times, the window is %0d", u_matcher.cell_times, window
             ));
      end
      for (int k = 1; k <= ITERATIONS; k++) begin
        share[k] = u_matcher.rounds_with_requests == 0 ? 0.0
            : 100.0 * u_matcher.maximal_count[k] / u_matcher.rounds_with_requests;
        $display("tb: matching maximal after %0d iterations in %0.2f%% of cell times", k, share[k]);
      end
      if (ITERATIONS >= 4 && share[4] < 97.0) begin
        fail($sformatf("matching maximal in %0.2f%% of cell times after four iterations", share[4]
             ));
      end
    end
`else
    fail("the matcher is not in the build, so matching quality was not measured");
`endif
    finish_test();
  endtask

  // Every input saturates one output: service must be strict round robin
  int fair_seq[$];

  task automatic test_fairness();
    int outstanding;
    int out;
    int cells;
    int warm;
    int bad_windows;
    out = 0;
    if (!$value$plusargs("outstanding=%d", outstanding)) outstanding = 6;
    if (!$value$plusargs("warm=%d", warm)) warm = 4 * RADIX;
    if (!$value$plusargs("cells=%d", cells)) cells = 12 * RADIX;
    cells += warm;
    max_cycles = (cells + 100) * CELL_BEATS * 4 + 20000;
    fair_seq.delete();
    fork
      begin
        while (fair_seq.size() < cells) begin
          @(posedge clk);
          if (m_axis_tvalid[out] && m_axis_tready[out] && !in_packet_out0) begin
            fair_seq.push_back(m_axis_tdest[out*8+:8]);
          end
        end
      end
      begin
        while (fair_seq.size() < cells) begin
          for (int p = 0; p < RADIX; p++) begin
            if (u_sb.occ[p] < outstanding && src_backlog[p] + feed_q[p].size() == 0) begin
              send(p, CELL_BYTES, out, 0, -1, 0);
            end
          end
          @(posedge clk);
        end
      end
    join
    bad_windows = 0;
    for (int i = warm; i + RADIX <= fair_seq.size(); i++) begin
      bit seen[RADIX];
      bit ok;
      ok = 1;
      for (int p = 0; p < RADIX; p++) seen[p] = 0;
      for (int j = i; j < i + RADIX; j++) begin
        if (fair_seq[j] >= RADIX || seen[fair_seq[j]]) ok = 0;
        else seen[fair_seq[j]] = 1;
      end
      if (!ok) begin
        bad_windows++;
        if (bad_windows <= 3) begin
          string text;
          text = "";
          for (int j = i; j < i + RADIX && j < i + 16; j++)
          text = {text, $sformatf(" %0d", fair_seq[j])};
          fail($sformatf(
               "cells %0d to %0d at output %0d are not one from each input:%s",
               i,
               i + RADIX - 1,
               out,
               text
               ));
        end
      end
    end
    $display("tb: fairness: %0d cells checked after %0d of warm-up, %0d bad windows",
             fair_seq.size() - warm, warm, bad_windows);
    drain(50000);
    finish_test();
  endtask

  always @(posedge clk) begin
    if (m_axis_tvalid[0] && m_axis_tready[0]) in_packet_out0 <= !m_axis_tlast[0];
  end

  // TREADY may drop for single cycles only, from a few cycles after reset on
  int ready_low_run[RADIX];
  int ready_faults = 0;
  int since_reset = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else begin
      since_reset <= since_reset + 1;
      for (int p = 0; p < RADIX; p++) begin
        ready_low_run[p] = s_axis_tready[p] === 1'b1 ? 0 : ready_low_run[p] + 1;
        if (since_reset > 4 && ready_low_run[p] == 2) begin
          ready_faults++;
          if (ready_faults <= 5)
            fail($sformatf("input %0d: TREADY low for two cycles in a row", p));
        end
      end
    end
  end

  // No port takes a transfer while reset is asserted. The first edge of the
  // reset at time zero is left out, because the outputs are unknown before it.
  int reset_edges = 0;
  int reset_faults = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      reset_edges <= 0;
    end else begin
      reset_edges <= reset_edges + 1;
      if (reset_edges > 0 && (s_axis_tready !== '0 || m_axis_tvalid !== '0 || pready !== 1'b0)) begin
        reset_faults++;
        if (reset_faults <= 5) fail("a port is ready or valid in reset");
      end
    end
  end

  always @(negedge rst_n) begin
    #1;
    if (|s_axis_tready === 1'b1 || |m_axis_tvalid === 1'b1 || pready === 1'b1)
      fail("a port is still ready or valid just after reset was asserted");
  end

  // Cells presented for dequeue per input, counted once per cell time
  int deq_cells[RADIX];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < RADIX; p++) deq_cells[p] = 0;
    end else if (int'(u_dut.seq_phase) == 1) begin
      for (int p = 0; p < RADIX; p++) if (u_dut.seq_deq_valid[p] === 1'b1) deq_cells[p]++;
    end
  end

  // Memory error events, the first few printed for diagnosis
  int ecc_events = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < RADIX; p++) begin
        if (u_dut.voq_ecc_corr_cnt[p*3+:3] != 0 || u_dut.voq_ecc_uncorr_cnt[p*3+:3] != 0) begin
          ecc_events++;
          if (ecc_events <= 4) begin
            $display("tb: cycle %0d: input %0d reports %0d single-bit and %0d double-bit errors",
                     cycle, p, u_dut.voq_ecc_corr_cnt[p*3+:3], u_dut.voq_ecc_uncorr_cnt[p*3+:3]);
          end
        end
      end
    end
  end

  // Multicast admission activity, printed by the multicast test
  int adm_requests = 0;
  int admissions = 0;
  int retirements = 0;
  int lanes_free = 0;
  int adm_inputs[RADIX];
  int flush_done_pulses = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (|u_dut.seq_flush_done) flush_done_pulses++;
      if (|u_dut.xpt_row_adm_free) lanes_free++;
      if (|u_dut.voq_adm_req) adm_requests++;
      if (u_dut.seq_adm_valid === 1'b1) begin
        admissions++;
        adm_inputs[u_dut.seq_adm_in]++;
      end
      if (u_dut.seq_adm_valid === 1'b1 && u_dut.seq_adm_retire === 1'b1) retirements++;
    end
  end

  // The tiles ignore a retirement, so its lane may take an admission again
  // in the next cycle. The free flag of lane l of input i is bit 2i + l.
  int retired_lane = -1;
  int retire_faults = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      retired_lane <= -1;
    end else begin
      if (retired_lane >= 0 && u_dut.xpt_row_adm_free[retired_lane] !== 1'b1
          && u_dut.seq_reinit[retired_lane/2] !== 1'b1 && u_dut.seq_flush_valid !== 1'b1) begin
        retire_faults++;
        if (retire_faults <= 3)
          fail($sformatf(
               "lane %0d of input %0d is not free after a retirement",
               retired_lane % 2,
               retired_lane / 2
               ));
      end
      retired_lane <= (u_dut.seq_adm_valid === 1'b1 && u_dut.seq_adm_retire === 1'b1)
          ? 2 * int'(u_dut.seq_adm_in) + int'(u_dut.seq_adm_lane) : -1;
    end
  end

  // A jumbo among single-cell packets at an output whose sink takes half the cycles
  task automatic test_jumbo_hold();
    int out;
    int jumbo_in;
    longint jumbo_sent;
    longint jumbo_done;
    longint bound;
    int small_cells;
    out = 0;
    jumbo_in = 1;
    small_cells = 2 * EGR_CELLS / (RADIX - 2) + 2;
    bound = 2 * (EGR_CELLS + 2 * MAX_PKT_CELLS) * CELL_BEATS * 2;
    max_cycles = 40 * bound + 100000;
    sink_ready[out] = 50;
    jumbo_sent = -1;
    jumbo_done = -1;
    fork
      begin
        // Single cells from every other input keep the output memory full
        while (jumbo_done < 0 && cycle < 20 * bound) begin
          for (int p = 2; p < RADIX; p++) begin
            if (u_sb.occ[p] < small_cells && src_backlog[p] + feed_q[p].size() == 0) begin
              send(p, CELL_BYTES, out, 1 % NUM_CLASSES, -1, 0);
            end
          end
          @(posedge clk);
        end
      end
      begin
        repeat (4 * EGR_CELLS * CELL_BEATS) @(posedge clk);
        send(jumbo_in, MAX_PKT_BYTES, out, 1 % NUM_CLASSES, -1, 0);
        while (src_backlog[jumbo_in] + feed_q[jumbo_in].size() != 0) @(posedge clk);
        jumbo_sent = cycle;
        while (jumbo_done < 0 && cycle < 20 * bound) begin
          @(posedge clk);
          if (m_axis_tvalid[out] && m_axis_tready[out] && m_axis_tlast[out]
              && m_axis_tdest[out*8+:8] == jumbo_in) begin
            jumbo_done = cycle;
          end
        end
      end
    join
    if (jumbo_done < 0) fail("the jumbo never left");
    else begin
      $display("tb: jumbo left %0d cycles after its last beat arrived, bound %0d",
               jumbo_done - jumbo_sent, bound);
      if (jumbo_done - jumbo_sent > bound) fail("jumbo held past its bound");
    end
    sink_ready[out] = 100;
    drain(100000);
    finish_test();
  endtask

  // One flow of back-to-back single-cell packets gets a cell every cell time
  task automatic test_b2b_flow();
    int in;
    int out;
    int packets;
    longint sop_times[$];
    int late;
    in = 1;
    out = RADIX - 1;
    packets = 200;
    max_cycles = packets * CELL_BEATS * 4 + 60000;
    for (int k = 0; k < packets; k++) send(in, CELL_BYTES, out, 0, -1, 0);
    fork
      begin
        while (sop_times.size() < packets && cycle < max_cycles / 2) begin
          @(posedge clk);
          if (u_dut.xb_eg_valid[out] === 1'b1 && u_dut.xb_eg_sop[out] === 1'b1) begin
            sop_times.push_back(cycle);
          end
        end
      end
    join
    if (sop_times.size() < packets) begin
      fail($sformatf("only %0d of %0d cells of the flow crossed", sop_times.size(), packets));
    end
    late = 0;
    for (int k = 17; k < sop_times.size(); k++) begin
      if (sop_times[k] - sop_times[k-1] != CELL_BEATS) begin
        late++;
        if (late <= 3) begin
          fail($sformatf(
               "cell %0d of the flow came %0d cycles after the one before",
               k,
               sop_times[k] - sop_times[k-1]
               ));
        end
      end
    end
    $display("tb: flow of %0d single-cell packets: %0d cells seen, %0d gaps after warm-up",
             packets, sop_times.size(), late);
    drain(20000);
    finish_test();
  endtask

  // Back-to-back 64-byte packets at full port rate are all accepted
  task automatic test_b2b_64();
    int in;
    int cells_per;
    int packets;
    int stalls;
    in = 0;
    cells_per = (64 + CELL_BYTES - 1) / CELL_BYTES;
    packets = (ING_CELLS - 8) / cells_per;
    max_cycles = packets * 64 + 40000;
    for (int k = 0; k < packets; k++) send(in, 64, random_dest(), $urandom % NUM_CLASSES, -1, 0);
    stalls = 0;
    @(posedge clk);
    while (src_backlog[in] + feed_q[in].size() != 0) begin
      @(posedge clk);
      if (s_axis_tvalid[in] && !s_axis_tready[in]) stalls++;
    end
    $display("tb: %0d back-to-back 64-byte packets, %0d cycles with TREADY low", packets, stalls);
    if (stalls != 0)
      fail($sformatf("TREADY low for %0d cycles on packets of an even beat count", stalls));
    drain(40000);
    for (int r = 2; r < 10; r++) begin
      if (u_sb.drop_cnt[in][r] != 0)
        fail($sformatf("%0d drops of reason %0d", u_sb.drop_cnt[in][r], r));
    end
    if (u_sb.rx_pkts[in] != packets)
      fail($sformatf("%0d of %0d packets accepted", u_sb.rx_pkts[in], packets));
    finish_test();
  endtask

  // Registers: identity, reset values, shadow and apply, errors, strobes, group table, IRQ
  task automatic test_regs();
    logic [31:0] data;
    logic [31:0] expected;
    logic [127:0] words;
    bit err;
    int busy_errors;
    max_cycles = 200000;

    reg_expect(REG_ID, ID_VALUE, "ID");
    expected = RADIX | (NUM_CLASSES << 8) | (ITERATIONS << 12) | (CELL_BEATS << 16)
        | ((DATA_W / 8) << 24);
    reg_expect(REG_CONFIG0, expected, "CONFIG0");
    reg_expect(REG_CONFIG1, ING_CELLS | (EGR_CELLS << 16), "CONFIG1");
    reg_expect(REG_CONFIG2, (MAX_PKT_BYTES & 16'hffff) | (MAX_PKT_CELLS << 16), "CONFIG2");

    // Reset values
    reg_expect(REG_CTRL, 0, "CTRL");
    reg_expect(REG_STATUS, 0, "STATUS");
    reg_expect(REG_IRQ_RAW, 0, "IRQ_RAW");
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
    reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS");
    reg_expect(REG_GRP_INDEX, 0, "GRP_INDEX");
    reg_expect(REG_GRP_CTRL, 0, "GRP_CTRL");
    words = '0;
    words[RADIX-1:0] = '1;
    for (int k = 0; k < 4; k++) begin
      reg_expect(REG_PORT_EN0 + 4 * k, words[k*32+:32], $sformatf("PORT_EN%0d", k));
      reg_expect(REG_PORT_EN_ACTIVE0 + 4 * k, words[k*32+:32], $sformatf("PORT_EN_ACTIVE%0d", k));
      reg_expect(REG_FLUSH_DONE0 + 4 * k, 0, $sformatf("FLUSH_DONE%0d", k));
    end
    for (int c = 0; c < 8; c++) begin
      reg_expect(REG_WEIGHT0 + 4 * c, c < NUM_CLASSES ? 1 : 0, $sformatf("WEIGHT%0d", c));
      reg_expect(REG_THRESH0 + 4 * c, c < NUM_CLASSES ? ING_CELLS : 0, $sformatf("THRESH%0d", c));
    end
    reg_expect(REG_ECC_CORR_LOG, 0, "ECC_CORR_LOG");
    reg_expect(REG_ECC_UNCORR_LOG, 0, "ECC_UNCORR_LOG");
    reg_expect(REG_DROP_LOG, 0, "DROP_LOG");
    for (int k = 0; k < 16; k++)
      reg_expect(REG_STATS + 4 * k, 0, $sformatf("port 0 counter %0d", k));
    if (irq !== 1'b0) fail("irq high after reset");

    // Errors: unmapped addresses and writes to read-only registers
    u_apb.read(16'h0018, data, err);
    if (!err || data !== 0) fail($sformatf("unmapped read: PSLVERR %0d data 0x%08h", err, data));
    u_apb.read(16'h0200, data, err);
    if (!err || data !== 0)
      fail($sformatf("unmapped read 0x200: PSLVERR %0d data 0x%08h", err, data));
    u_apb.write(16'h0FFC, 32'hffff_ffff, err);
    if (!err) fail("unmapped write without PSLVERR");
    u_apb.write(REG_ID, 32'h0, err);
    if (!err) fail("write to ID without PSLVERR");
    reg_expect(REG_ID, ID_VALUE, "ID after a write");
    u_apb.write(REG_CONFIG0, 32'h0, err);
    if (!err) fail("write to CONFIG0 without PSLVERR");
    u_apb.write(REG_STATS + 4, 32'h5, err);
    if (!err) fail("write to a counter without PSLVERR");
    reg_expect(REG_STATS + 4, 0, "counter after a write");

    // Field widths, strobes and classes that do not exist
    reg_write(REG_WEIGHT0 + 4 * (NUM_CLASSES - 1), 32'hffff_ff35);
    reg_expect(REG_WEIGHT0 + 4 * (NUM_CLASSES - 1), 32'h35, "WEIGHT field");
    u_apb.write_strb(REG_WEIGHT0 + 4 * (NUM_CLASSES - 1), 32'h0000_0077, 4'b0010, err);
    if (err) fail("strobed write ended with PSLVERR");
    reg_expect(REG_WEIGHT0 + 4 * (NUM_CLASSES - 1), 32'h35, "WEIGHT after a write without byte 0");
    u_apb.write_strb(REG_THRESH0, 32'h0000_0201, 4'b0001, err);
    reg_expect(REG_THRESH0, (ING_CELLS & 32'h300) | 32'h01, "THRESH0 after a byte 0 write");
    reg_write(REG_THRESH0, ING_CELLS);
    if (NUM_CLASSES < 8) begin
      reg_write(REG_THRESH0 + 4 * NUM_CLASSES, 32'h5);
      reg_expect(REG_THRESH0 + 4 * NUM_CLASSES, 0, "THRESH of a class that does not exist");
    end
    reg_write(REG_WEIGHT0 + 4 * (NUM_CLASSES - 1), 32'h1);

    // Shadow and apply: the shadow reads back at once, the active enables after apply
    if (RADIX > 4) begin
      words = '0;
      words[RADIX-1:0] = '1;
      words[2] = 1'b0;
      reg_write(REG_PORT_EN0, words[31:0]);
      reg_expect(REG_PORT_EN0, words[31:0], "PORT_EN0 shadow");
      words[2] = 1'b1;
      reg_expect(REG_PORT_EN_ACTIVE0, words[31:0], "PORT_EN_ACTIVE0 before apply");
      apply_config();
      words[2] = 1'b0;
      reg_expect(REG_PORT_EN_ACTIVE0, words[31:0], "PORT_EN_ACTIVE0 after apply");
      active_en = words[RADIX-1:0];
      u_sb.set_port_en(active_en);
      wait_flush_done(2, err);
      reg_read(REG_FLUSH_DONE0, data);
      if (data !== 32'h4) fail($sformatf("FLUSH_DONE0 reads 0x%08h after disabling port 2", data));
      reg_read(REG_IRQ_RAW, data);
      if (!data[IRQ_FLUSH_DONE]) fail("IRQ_RAW.FLUSH_DONE not set");
      reg_write(REG_FLUSH_DONE0, 32'h4);
      reg_expect(REG_FLUSH_DONE0, 0, "FLUSH_DONE0 after clearing");
      reg_write(REG_IRQ_RAW, 32'h3f);
      set_port_enables('1);
    end

    // Group table: write, read back, and writes refused while busy
    busy_errors = 0;
    for (int g = 0; g < CELL_BEATS; g++) begin
      logic [127:0] members;
      members = '0;
      for (int w = 0; w < 4; w++) members[w*32+:32] = $urandom;
      members = members & ((128'h1 << RADIX) - 1);
      reg_write(REG_GRP_INDEX, 10 + g);
      for (int k = 0; k < 4; k++) reg_write(REG_GRP_DATA0 + 4 * k, members[k*32+:32]);
      repeat (g) @(posedge clk);
      reg_write(REG_GRP_CTRL, 32'h1);
      u_apb.write(REG_GRP_INDEX, 99, err);
      if (err) busy_errors++;
      wait_group_idle();
      u_sb.set_group(10 + g, members[RADIX-1:0]);
      reg_expect(REG_GRP_INDEX, err ? 10 + g : 99, "GRP_INDEX after a write while busy");
      reg_write(REG_GRP_INDEX, 0);
      for (int k = 0; k < 4; k++) reg_write(REG_GRP_DATA0 + 4 * k, 0);
      reg_write(REG_GRP_INDEX, 10 + g);
      reg_write(REG_GRP_CTRL, 32'h2);
      wait_group_idle();
      for (int k = 0; k < 4; k++) begin
        reg_expect(REG_GRP_DATA0 + 4 * k, members[k*32+:32], $sformatf(
                   "group %0d word %0d", 10 + g, k));
      end
    end
    if (busy_errors == 0) fail("no write was refused while GRP_CTRL.BUSY was set");

    // Interrupt and log of a drop
    reg_write(REG_IRQ_ENABLE, 1 << IRQ_DROP);
    send(1, 20, 0, 0, -1, 0);
    drain(5000);
    if (irq !== 1'b1) fail("irq low after an enabled drop event");
    reg_read(REG_DROP_LOG, data);
    if (data !== ((1 << 31) | (1 << 16) | RSN_RUNT)) fail($sformatf("DROP_LOG reads 0x%08h", data));
    reg_expect(REG_IRQ_STATUS, 1 << IRQ_DROP, "IRQ_STATUS");
    reg_write(REG_IRQ_RAW, 1 << IRQ_DROP);
    reg_write(REG_DROP_LOG, 1 << 31);
    reg_expect(REG_DROP_LOG, (1 << 16) | RSN_RUNT, "DROP_LOG after clearing VALID");
    if (irq !== 1'b0) fail("irq high after clearing");
    reg_write(REG_IRQ_ENABLE, 0);

    // Counters against the scoreboard after some traffic
    for (int k = 0; k < 4 * RADIX; k++) begin
      send(k % RADIX, random_size(), random_dest(), $urandom % NUM_CLASSES, -1, 4);
    end
    drain(200000);
    finish_test();
  endtask

  // Reset in mid-traffic, then a transfer and an APB access at once
  task automatic test_reset_mid();
    logic [31:0] data;
    bit err;
    bit ready_seen;
    max_cycles = 400000;
    if (!$value$plusargs("min_gap=%d", min_gap)) min_gap = 8;
    max_gap = 2 * CELL_BEATS;
    start_random(1000);
    repeat (3000 + $urandom % 500) @(posedge clk);
    #2;
    stop_traffic = 1;
    rst_n = 1'b0;
    wait_generators();
    repeat (5) @(posedge clk);
    stop_traffic = 0;
    @(negedge clk);
    rst_n = 1'b1;
    active_en = '1;
    send(0, 64, 1 % RADIX, 0, -1, 0);
    fork
      u_apb.read(REG_ID, data, err);
      begin
        @(posedge clk);
        @(posedge clk);
        ready_seen = s_axis_tvalid[0] && s_axis_tready[0];
      end
    join
    if (err || data !== ID_VALUE)
      fail($sformatf("first APB read after reset: 0x%08h err %0d", data, err));
    if (!ready_seen) fail("no transfer in the first cycle after reset");
    start_random(20);
    wait_generators();
    drain(200000);
    finish_test();
  endtask

  // Multicast groups mixed with unicast
  task automatic test_multicast();
    int packets;
    max_cycles = 400000;
    if (!$value$plusargs("pkts=%d", packets)) packets = 30;
    mc_groups = 6;
    write_group(1, 1);
    write_group(2, '1);
    write_group(3, (1 << (RADIX / 2)) | 2);
    write_group(4, {RADIX / 2{2'b01}});
    write_group(5, 0);
    write_group(6, {RADIX / 2{2'b10}});
    // One packet per group first, each on an idle fabric
    for (int g = 1; g <= mc_groups; g++) begin
      int delivered_before;
      delivered_before = u_sb.delivered;
      send(g % RADIX, 300, 256 + g, g % NUM_CLASSES, -1, 0);
      drain(4000);
      $display(
          "tb: multicast to group %0d: %0d copies delivered, %0d cycles with requests, %0d admissions, %0d retired, %0d cycles with a free lane",
          g, u_sb.delivered - delivered_before, adm_requests, admissions, retirements, lanes_free);
    end
    mc_pct  = 40;
    bad_pct = 0;
    min_gap = 8;
    max_gap = 2 * CELL_BEATS;
    for (int p = 0; p < RADIX; p++) sink_ready[p] = urand_range(50, 100);
    start_random(packets);
    wait_generators();
    drain(200000);
    for (int p = 0; p < RADIX; p++) sink_ready[p] = 100;
    finish_test();
  endtask

  // Port disable and enable at idle
  task automatic test_port_disable();
    logic [RADIX-1:0] enables;
    int port;
    bit done;
    max_cycles = 400000;
    port = RADIX / 2 + 1;
    start_random(10);
    wait_generators();
    drain(100000);
    enables = '1;
    enables[port] = 1'b0;
    set_port_enables(enables);
    wait_flush_done(port, done);
    if (!done) begin
      fail(
          $sformatf(
          "FLUSH_DONE not set after the disable (%0d cycles with seq_flush_done)", flush_done_pulses
          ));
    end
    bad_pct = 0;
    for (int k = 0; k < 20; k++) begin
      send(port, random_size(), k % RADIX, 0, -1, 8);
      send(k % RADIX, random_size(), port, 0, -1, 8);
    end
    start_random(10);
    wait_generators();
    drain(100000);
    set_port_enables('1);
    start_random(10);
    wait_generators();
    drain(100000);
    finish_test();
  endtask

  // One injection per time step, because the helper keeps one request
  task automatic g_inject_hook(input int port, input int addr, input bit double_error);
    inject_port   = port;
    inject_addr   = addr;
    inject_double = double_error;
    ->inject_ev;
    #1;
  endtask

  // Memory errors in the input data memory of one input, behind a stalled output
  task automatic test_ecc();
    int in;
    int out;
    int packets;
    int lost;
    int deq_before;
    int words;
    bit double_error;
    logic [31:0] data;
    logic [31:0] count;
    max_cycles = 300000;
    in = 1;
    out = 2;
    double_error = $test$plusargs("double");
    packets = EGR_CELLS / 8 + ING_CELLS / 16;
    reg_write(REG_IRQ_ENABLE, 32'h3f);
    sink_ready[out] = 0;
    for (int k = 0; k < packets; k++) send(in, 8 * CELL_BYTES, out, 0, -1, 4);
    while (!sources_idle()) @(posedge clk);
    repeat (200 * CELL_BEATS) @(posedge clk);

    // Flip one or two bits of every word, so each stored cell has an error
    for (int a = 0; a < ING_CELLS * CELL_BEATS / 2; a++) begin
      g_inject_hook(in, a, double_error);
    end
    deq_before = deq_cells[in];
    repeat (2) @(posedge clk);
    sink_ready[out] = 100;
    repeat (400 * CELL_BEATS) @(posedge clk);
    if (double_error) begin
      lost = u_sb.forgive(in, out);
      $display("tb: %0d packets did not arrive", lost);
    end
    drain(20000);

    reg_read(REG_STATS + 16'h40 * in + 4 * (double_error ? 13 : 12), count);
    $display("tb: %s errors: %0d counted at input %0d", double_error ? "double-bit" : "single-bit",
             count, in);
    if (count == 0) fail("no memory error counted");
    reg_read(double_error ? REG_ECC_UNCORR_LOG : REG_ECC_CORR_LOG, data);
    if (data[31] !== 1'b1 || data[26:24] !== 3'd0 || data[22:16] !== in) begin
      fail($sformatf("ECC log reads 0x%08h", data));
    end
    reg_read(REG_IRQ_RAW, data);
    if (!data[double_error?1 : 0]) fail($sformatf("IRQ_RAW reads 0x%08h", data));
    if (irq !== 1'b1) fail("irq low after a memory error");

    // Every word read after the flips holds an error, and each read counts once
    words = (deq_cells[in] - deq_before) * (CELL_BEATS / 2);
    $display("tb: %0d cells read after the flips, %0d words", deq_cells[in] - deq_before, words);
    u_sb.expect_ecc(in, double_error, words, words);
    if (double_error) begin
      reg_read(REG_STATS + 16'h40 * out + 4 * 11, count);
      $display("tb: %0d packets lost, EGR_ERR_DROP of output %0d reads %0d", lost, out, count);
      if (lost == 0) fail("no packet was lost to double-bit errors");
    end
    finish_test();
  endtask

  // Back-to-back packets of whole cells at a stalled output: the class
  // threshold and then the buffer run out, and the model must decide every
  // drop itself, because no cell is read while the bounds are compared
  task automatic test_occupancy_b2b();
    int in;
    int out;
    int cls;
    int limit;
    max_cycles = 400000;
    in = 1;
    out = 2;
    cls = NUM_CLASSES - 1;
    limit = ING_CELLS / 4;
    sink_ready[out] = 0;

    // Fill the output's memory first, so nothing more crosses
    for (int k = 0; k < EGR_CELLS / 4 + 1; k++) send(in, 4 * CELL_BYTES, out, 0, -1, 0);
    while (!sources_idle()) @(posedge clk);
    repeat (EGR_CELLS * CELL_BEATS) @(posedge clk);
    set_thresholds(cls, limit);

    // The class reaches its threshold with packets of one to three cells
    for (int k = 0; k < 2 * limit / 2; k++) send(in, (1 + k % 3) * CELL_BYTES, out, cls, -1, 0);
    // The other classes use up the buffer
    for (int k = 0; k < ING_CELLS / 2; k++)
      send(in, (1 + k % 3) * CELL_BYTES, out, k % (NUM_CLASSES > 1 ? NUM_CLASSES - 1 : 1), -1, 0);
    while (!sources_idle()) @(posedge clk);
    repeat (20 * CELL_BEATS) @(posedge clk);
    $display("tb: %0d threshold and %0d no-buffer drops, %0d left to the ingress report",
             u_sb.drop_cnt[in][RSN_THRESH], u_sb.drop_cnt[in][RSN_NOBUF], u_sb.report_decided);
    if (NUM_CLASSES > 1 && u_sb.drop_cnt[in][RSN_THRESH] == 0) fail("no threshold drop");
    if (u_sb.drop_cnt[in][RSN_NOBUF] == 0) fail("no buffer drop");
    if (u_sb.report_decided != 0) fail("occupancy drops the model could not decide");
    sink_ready[out] = 100;
    drain(200000);
    set_thresholds(cls, ING_CELLS);
    finish_test();
  endtask

  // Port disable and memory errors under traffic

  int reinit_pulses[RADIX];
  int flush_pulses [RADIX];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < RADIX; p++) begin
        reinit_pulses[p] = 0;
        flush_pulses[p]  = 0;
      end
    end else begin
      for (int p = 0; p < RADIX; p++) begin
        if (u_dut.seq_reinit[p] === 1'b1) begin
          reinit_pulses[p]++;
          $display("tb: cycle %0d: input %0d reinitialized (%s)", cycle, p,
                   active_en[p] ? "after a memory error" : "disabled");
        end
      end
      if (u_dut.seq_flush_valid === 1'b1) flush_pulses[u_dut.seq_flush_port]++;
    end
  end

  // Flip bits in every word of one memory of one input
  task automatic inject_all(input int port, input int mem, input int depth, input bit double_error);
    for (int a = 0; a < depth; a++) inject_entry(port, mem, a, double_error);
  endtask

  task automatic inject_entry(input int port, input int mem, input int addr,
                              input bit double_error);
    if (mem == MEM_DATA) begin
      g_inject_hook(port, addr, double_error);
    end else begin
      mem_inject_port = port;
      mem_inject_mem = mem;
      mem_inject_addr = addr;
      mem_inject_double = double_error;
      ->mem_inject_ev;
      #1;
    end
  endtask

  // Entries of each memory that can hold a live word
  function automatic int memory_depth(input int mem);
    return mem == MEM_DATA ? ING_CELLS * CELL_BEATS / 2 : ING_CELLS;
  endfunction

  // Fill an output's memory from one input behind its stalled sink, so that
  // later cells for it stay queued at the input
  task automatic fill_egress(input int in, input int out);
    sink_ready[out] = 0;
    for (int k = 0; k < EGR_CELLS / 4 + 1; k++) send(in, 4 * CELL_BYTES, out, 0, -1, 0);
    while (!sources_idle()) @(posedge clk);
    repeat (EGR_CELLS * CELL_BEATS / 2) @(posedge clk);
  endtask

  task automatic disable_ports(input logic [RADIX-1:0] ports);
    set_port_enables(active_en & ~ports);
  endtask

  // Cells the matcher holds for an output at an input, every class
  function automatic int queued_for(input int in, input int out);
    int cells;
    cells = 0;
`ifdef SXB_REF_MATCHER
    for (int c = 0; c < NUM_CLASSES; c++) cells += u_matcher.pending[u_matcher.voq(in, out, c)];
`endif
    return cells;
  endfunction

  // FLUSH_DONE of the port must rise, with its interrupt. An egress that has
  // started a packet finishes it first, so a stalled sink is released when
  // the flag does not come while a packet waits on it.
  task automatic expect_flush_done(input int port);
    bit done;
    logic [31:0] data;
    wait_flush_done(port, done);
    if (!done && m_axis_tvalid[port] === 1'b1 && sink_ready[port] == 0) begin
      $display("tb: cycle %0d: port %0d holds a started packet, its sink is released", cycle, port);
      sink_ready[port] = 100;
      wait_flush_done(port, done);
    end
    if (!done) begin
      fail($sformatf(
           "port %0d: FLUSH_DONE not set after the disable (%0d flush pulses)",
           port,
           flush_pulses[port]
           ));
      return;
    end
    $display("tb: cycle %0d: port %0d flushed", cycle, port);
    reg_read(REG_IRQ_RAW, data);
    if (!data[IRQ_FLUSH_DONE]) fail("IRQ_RAW.FLUSH_DONE not set after a flush");
    reg_read(REG_IRQ_ENABLE, data);
    if (data[IRQ_FLUSH_DONE] && irq !== 1'b1) fail("irq low with FLUSH_DONE enabled and raised");
    reg_write(REG_FLUSH_DONE0 + 4 * (port / 32), 1 << (port % 32));
    reg_read(REG_FLUSH_DONE0 + 4 * (port / 32), data);
    if (data[port%32]) fail($sformatf("FLUSH_DONE of port %0d did not clear", port));
  endtask

  // The interrupt bit is shared by every port, so it is cleared once all
  // expected flushes have been seen
  task automatic clear_flush_irq();
    logic [31:0] data;
    reg_write(REG_IRQ_RAW, 1 << IRQ_FLUSH_DONE);
    reg_read(REG_IRQ_RAW, data);
    if (data[IRQ_FLUSH_DONE]) fail("IRQ_RAW.FLUSH_DONE did not clear");
  endtask

  // Run the random generators until stop_background
  task automatic start_background(input int groups);
    mc_groups = groups;
    stop_traffic = 0;
    start_random(1 << 30);
  endtask

  task automatic stop_background();
    stop_traffic = 1;
    wait_generators();
    stop_traffic = 0;
  endtask

  // Traffic from and to a port that came back
  task automatic both_ways(input int port, input int packets);
    for (int k = 0; k < packets; k++) begin
      int other;
      other = (port + 1 + k % (RADIX - 1)) % RADIX;
      send(port, random_size(), other, k % NUM_CLASSES, -1, 4);
      send(other, random_size(), port, (k + 1) % NUM_CLASSES, -1, 4);
    end
  endtask

  // A port disabled under mixed traffic, with cells for it at every input
  task automatic test_port_disable_load();
    int port;
    int second;
    int waited;
    int short_inputs;
    string short_list;
    bit stall;
    bit two;
    logic [RADIX-1:0] members;
    max_cycles = 3000000;
    stall = $test$plusargs("stall");
    two = $test$plusargs("two");
    port = RADIX / 2 + 1;
    second = 2;
    reg_write(REG_IRQ_ENABLE, 1 << IRQ_FLUSH_DONE);
    write_group(1, (1 << port) | (1 << ((port + 1) % RADIX)));
    write_group(2, '1);
    members = '0;
    for (int p = 0; p < RADIX; p++) members[p] = $urandom % 2;
    members[port] = 1'b1;
    write_group(3, members);
    mc_pct  = 20;
    bad_pct = 0;
    min_gap = 0;
    max_gap = CELL_BEATS;
    for (int p = 0; p < RADIX; p++) sink_ready[p] = urand_range(30, 100);

    // Cells pile up for the port behind its stalled sink. An input whose
    // packet for the port was dropped for lack of room gets another. With
    // the sink stalled until the flush, no new multicast is sent before the
    // disable. A lane stuck on a packet for the port keeps every later
    // packet of its classes waiting, and these could fill an input's buffer
    // before any unicast cell for the port is queued there.
    start_background(3);
    repeat (2000) @(posedge clk);
    sink_ready[port] = 0;
    if (stall) mc_pct = 0;
    waited = 0;
    do begin
      short_inputs = 0;
      short_list   = "";
      for (int p = 0; p < RADIX; p++) begin
        if (p == port || queued_for(p, port) != 0) continue;
        short_inputs++;
        short_list = $sformatf("%s %0d", short_list, p);
        if (waited % (64 * CELL_BEATS) == 0) send(p, 4 * CELL_BYTES, port, p % NUM_CLASSES, -1, 0);
      end
      repeat (CELL_BEATS) @(posedge clk);
      waited += CELL_BEATS;
    end while (short_inputs != 0 && waited < 40000);
    if (short_inputs != 0) fail($sformatf("inputs%s hold no cell for port %0d", short_list, port));
    if (!stall) sink_ready[port] = urand_range(30, 100);
    mc_pct = 20;

    // Disable, then the flush must end while traffic goes on
    $display("tb: cycle %0d: disabling port %0d", cycle, port);
    disable_ports(1 << port);
    if (two) begin
      $display("tb: cycle %0d: disabling port %0d", cycle, second);
      disable_ports(1 << second);
    end
    expect_flush_done(port);
    if (two) expect_flush_done(second);
    clear_flush_irq();
    repeat (2000) @(posedge clk);

    // Back again, carrying traffic both ways
    sink_ready[port] = urand_range(30, 100);
    set_port_enables('1);
    both_ways(port, 2 * RADIX);
    if (two) both_ways(second, RADIX);
    repeat (4000) @(posedge clk);
    stop_background();
    drain(400000);
    for (int p = 0; p < RADIX; p++) sink_ready[p] = 100;
    $display("tb: input flush counts: %0d flushes seen, FLUSH_CELLS expected at input 0: %0d",
             flush_pulses[port], u_sb.flush_cells[0]);
    finish_test();
  endtask

  // An output disabled while a jumbo to it is partly across and its sink is stalled
  task automatic test_disable_jumbo();
    int out;
    int in;
    int cls;
    int key;
    int waited;
    max_cycles = 400000;
    out = RADIX - 2;
    in = 1;
    cls = 1 % NUM_CLASSES;
    sink_ready[out] = 0;
    for (int p = 2; p < RADIX; p++) if (p != out) send(p, 2 * CELL_BYTES, out, 0, -1, 0);
    send(in, MAX_PKT_BYTES, out, cls, -1, 0);
    key = u_sb.key_of(in, out, cls, 0);
    waited = 0;
    while (u_sb.crossed[key] < MAX_PKT_CELLS / 3 && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (u_sb.crossed[key] < MAX_PKT_CELLS / 3) fail("the jumbo did not start crossing");
    $display("tb: cycle %0d: %0d of %0d cells of the jumbo across, disabling output %0d", cycle,
             u_sb.crossed[key], MAX_PKT_CELLS, out);
    disable_ports(1 << out);
    expect_flush_done(out);
    $display("tb: FLUSH_CELLS expected at input %0d: %0d", in, u_sb.flush_cells[in]);
    sink_ready[out] = 100;
    set_port_enables('1);
    both_ways(out, RADIX);
    send(in, MAX_PKT_BYTES, out, cls, -1, 0);
    drain(200000);
    finish_test();
  endtask

  // Packets arriving from and to a port at the moment it is disabled
  task automatic test_disable_arriving();
    int port;
    int in;
    int other;
    max_cycles = 400000;
    port = 2;
    in = 1;
    other = 3;
    send(in, MAX_PKT_BYTES, port, 0, -1, 0);
    send(port, MAX_PKT_BYTES, other, 1 % NUM_CLASSES, -1, 0);
    send(other, 4 * CELL_BYTES, in, 0, -1, 0);
    while (!(s_axis_tvalid[in] && s_axis_tready[in])) @(posedge clk);
    repeat (MAX_PKT_BYTES / BEAT_BYTES / 4) @(posedge clk);
    if (src_backlog[in] == 0) fail("the packet to the port ended before the disable");
    disable_ports(1 << port);
    if (src_backlog[in] == 0 || src_backlog[port] == 0)
      fail("a packet ended before the apply, the case is not reached");
    expect_flush_done(port);
    drain(100000);
    if (u_sb.drop_cnt[in][RSN_DEST] != 1)
      fail($sformatf(
           "input %0d: %0d DROP_DEST predicted, expected 1", in, u_sb.drop_cnt[in][RSN_DEST]));
    if (u_sb.drop_cnt[port][RSN_DISABLED] != 1)
      fail($sformatf(
           "input %0d: %0d DROP_DISABLED predicted, expected 1",
           port,
           u_sb.drop_cnt[port][RSN_DISABLED]
           ));
    set_port_enables('1);
    both_ways(port, RADIX);
    drain(200000);
    finish_test();
  endtask

  // A disabled port in the group of the active multicast packet and of queued ones
  task automatic test_disable_mc_member();
    int port;
    int in;
    int witness;
    int cls;
    int waited;
    int key;
    max_cycles = 400000;
    in = 0;
    port = 3;
    // At RADIX 4 the last port is the disabled one, so port 1 is the witness
    witness = RADIX - 1 != port ? RADIX - 1 : 1;
    cls = 1 % NUM_CLASSES;
    write_group(4, (1 << port) | (1 << witness) | (1 << (RADIX / 2)));
    for (int k = 0; k < 4; k++) send(in, 40 * CELL_BYTES, 256 + 4, cls, -1, 0);
    for (int p = 1; p < RADIX; p++) if (p != port) send(p, 3 * CELL_BYTES, port, 0, -1, 8);
    key = u_sb.key_of(in, witness, cls, 1);
    waited = 0;
    while (u_sb.crossed[key] < 20 && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (u_sb.crossed[key] < 20) fail("the multicast packet did not start crossing");
    $display("tb: cycle %0d: %0d multicast cells across, disabling port %0d", cycle,
             u_sb.crossed[key], port);
    disable_ports(1 << port);
    if (u_sb.tx_pkts[witness] != 0 || u_sb.crossed[key] >= 40)
      fail("the first packet crossed whole to the witness before the disable, the case is not reached");
    expect_flush_done(port);
    set_port_enables('1);
    send(in, 10 * CELL_BYTES, 256 + 4, cls, -1, 0);
    both_ways(port, RADIX);
    drain(200000);
    finish_test();
  endtask

  // The scoreboard's number of the first packet from an input to a
  // multicast group with this many bytes, or -1
  function automatic int find_mc_packet(input int src, input int group, input int bytes);
    for (int n = 0; n < u_sb.next_packet; n++) begin
      if (u_sb.pk_src[n] == src && u_sb.pk_mc[n] && u_sb.pk_dest[n] == group
          && u_sb.pk_bytes[n] == bytes)
        return n;
    end
    return -1;
  endfunction

  function automatic bit still_expected(input int key, input int n);
    for (int k = 0; k < u_sb.expect_q[key].size(); k++) if (u_sb.expect_q[key][k] == n) return 1;
    return 0;
  endfunction

  // Packets of a group that will lose its member and of the live group 6 in
  // turn, the first one larger
  task automatic send_retiring(input int in, input int group, input int cls, input int first_cells);
    send(in, first_cells * CELL_BYTES, 256 + group, cls, -1, 0);
    send(in, 4 * CELL_BYTES, 256 + group, cls, -1, 0);
    for (int k = 0; k < 3; k++) begin
      send(in, (2 - k % 2) * CELL_BYTES, 256 + group, cls, -1, 0);
      send(in, (3 + k) * CELL_BYTES, 256 + 6, cls, -1, 0);
    end
  endtask

  // A group whose only enabled member is disabled. At two inputs a class 0
  // jumbo of the group is part way across. At two others a class 2 packet of
  // the group is admitted on lane 1, and class 0 keeps it from sending any
  // cell. Behind them, packets of the group alternate with packets of a live
  // group, with unicast traffic beside. The flush retires the admitted
  // packets, the admission retires the waiting ones, and each live packet is
  // admitted on the lane a retirement has just left. The group is a high
  // entry, so that the ingress still accepts its packets for a while after
  // the flush, and those are retired at admission with no flush behind them.
  //
  // Each of the four streams takes the next input after 0 that is not the
  // port. At RADIX 4 only three inputs are left, so the fourth stream shares
  // input 1 with the first jumbo and uses that input's other lane.
  localparam STREAMS = 4;

  task automatic test_disable_mc_only();
    int port;
    int group;
    int late;
    int inputs[$];
    int stream_in[STREAMS];
    int stream_cls[STREAMS];
    int first_cells[STREAMS];
    int first_pkt[STREAMS];
    int streams_at[RADIX];
    int waited;
    int partial;
    bit reached;
    max_cycles = 800000;
    port = RADIX > 4 ? RADIX - 3 : RADIX - 1;
    for (int p = 1; p <= RADIX && inputs.size() < STREAMS; p++) begin
      if (p % RADIX != port) inputs.push_back(p % RADIX);
    end
    for (int p = 0; p < RADIX; p++) streams_at[p] = 0;
    for (int j = 0; j < STREAMS; j++) begin
      stream_in[j] = inputs[j%inputs.size()];
      stream_cls[j] = j < 2 ? 0 : 2 % NUM_CLASSES;
      first_cells[j] = j < 2 ? MAX_PKT_CELLS : 8;
      first_pkt[j] = -1;
      streams_at[stream_in[j]]++;
    end
    group = 250;
    write_group(group, 1 << port);
    write_group(6, 1 << 0);

    // Unicast beside
    for (int p = 0; p < RADIX; p++) begin
      if (p == port) continue;
      for (int k = 0; k < 3; k++) begin
        send(p, (1 + k) * CELL_BYTES, (p + 1 + k) % RADIX == port ? 0 : (p + 1 + k) % RADIX,
             k % NUM_CLASSES, -1, 4);
      end
    end

    // The jumbos first, then the lane 1 packets once the jumbos hold the port
    for (int j = 0; j < 2; j++) send_retiring(stream_in[j], group, stream_cls[j], MAX_PKT_CELLS);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      partial = 0;
      for (int j = 0; j < 2; j++) begin
        int in;
        in = stream_in[j];
        if (first_pkt[j] < 0) first_pkt[j] = find_mc_packet(in, group, first_cells[j] * CELL_BYTES);
        if (first_pkt[j] >= 0 && u_sb.crossed[u_sb.key_of(in, port, stream_cls[j], 1)] > 0)
          partial++;
      end
    end while (partial != 2 && waited < 100000);
    for (int j = 2; j < STREAMS; j++)
      send_retiring(stream_in[j], group, stream_cls[j], first_cells[j]);

    // Unicast to the port waits behind class 0 until the flush
    for (int p = 0; p < RADIX; p++) begin
      if (p == port) continue;
      for (int k = 0; k < 2; k++) send(p, 2 * CELL_BYTES, port, 1 % NUM_CLASSES, -1, 4);
    end

    // Disable once every packet has arrived, every first packet is admitted,
    // and the jumbos are part way across while the lane 1 packets have sent
    // nothing
    waited  = 0;
    reached = 0;
    while (!reached && waited < 100000) begin
      @(posedge clk);
      waited++;
      reached = 1;
      partial = 0;
      for (int j = 0; j < STREAMS; j++) begin
        int in;
        int key;
        in  = stream_in[j];
        key = u_sb.key_of(in, port, stream_cls[j], 1);
        if (first_pkt[j] < 0) first_pkt[j] = find_mc_packet(in, group, first_cells[j] * CELL_BYTES);
        if (first_pkt[j] < 0 || src_backlog[in] + feed_q[in].size() != 0) begin
          reached = 0;
          continue;
        end
        if (!still_expected(key, first_pkt[j]) || !u_sb.pk_admitted[first_pkt[j]]) reached = 0;
        if (stream_cls[j] == 0 && u_sb.crossed[key] > 0) partial++;
        if (stream_cls[j] != 0 && u_sb.crossed[key] != 0) reached = 0;
      end
      if (partial != 2) reached = 0;
    end
    if (!reached) fail("the multicast packets were not admitted and part way across");
    $display("tb: cycle %0d: %0d jumbos part way across, disabling port %0d", cycle, partial, port);
    disable_ports(1 << port);
    expect_flush_done(port);

    // More of the group right after the flush, each ahead of a live packet
    for (int j = 0; j < STREAMS; j++) begin
      for (int k = 0; k < 3; k++) begin
        send(stream_in[j], CELL_BYTES, 256 + group, stream_cls[j], -1, 0);
        send(stream_in[j], 2 * CELL_BYTES, 256 + 6, stream_cls[j], -1, 0);
      end
    end
    drain(100000);

    // Every packet of the group that was accepted is retired, five per
    // stream sent before the disable
    late = 0;
    for (int in = 0; in < RADIX; in++) begin
      if (streams_at[in] == 0) continue;
      $display("tb: input %0d: MC_RETIRED expected %0d, FLUSH_CELLS expected %0d", in,
               u_sb.mc_retired[in], u_sb.flush_cells[in]);
      if (u_sb.mc_retired[in] < 5 * streams_at[in])
        fail($sformatf(
             "input %0d: %0d packets retired in the model, %0d sent before the disable",
             in,
             u_sb.mc_retired[in],
             5 * streams_at[in]
             ));
      late += u_sb.mc_retired[in] - 5 * streams_at[in];
    end
    $display("tb: %0d packets of the group accepted after the flush", late);
    if (late == 0) fail("no packet of the group was accepted after the flush");
    set_port_enables('1);
    both_ways(port, RADIX);
    for (int j = 0; j < STREAMS; j++) send(stream_in[j], 2 * CELL_BYTES, 256 + group, stream_cls[j], -1, 8);
    drain(200000);
    finish_test();
  endtask

  // Single-cell packets of a group whose only member is then disabled, on
  // both lanes of several inputs, so admissions meet the apply that disables
  // the member. Packets of a live group are mixed in.
  task automatic test_disable_mc_stream();
    int port;
    int delay;
    max_cycles = 800000;
    port = RADIX - 3;
    if (!$value$plusargs("delay=%d", delay)) delay = 0;
    write_group(5, 1 << port);
    write_group(6, (1 << 0) | (1 << port));
    for (int p = 0; p < RADIX; p++) begin
      if (p == port) continue;
      for (int k = 0; k < 40; k++) begin
        send(p, CELL_BYTES, 256 + (k % 5 == 4 ? 6 : 5), k % 2 == 0 ? 0 : 2 % NUM_CLASSES, -1, 0);
      end
    end
    repeat (200 + delay) @(posedge clk);
    $display("tb: cycle %0d: admissions %0d, disabling port %0d", cycle, admissions, port);
    disable_ports(1 << port);
    expect_flush_done(port);
    drain(100000);
    for (int p = 0; p < RADIX; p++)
      $display("tb: input %0d: MC_RETIRED expected %0d", p, u_sb.mc_retired[p]);
    set_port_enables('1);
    both_ways(port, RADIX);
    drain(200000);
    finish_test();
  endtask

  // Cells handed to the ingress of one input, in order, so a test can find
  // the entries of the packets it sent
  localparam CELL_W = $clog2(ING_CELLS);
  localparam ECC_UNICAST = 5;
  localparam ECC_MULTICAST = 3;
  int alloc_port = -1;
  int alloc_log[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_log.delete();
    end else if (alloc_port >= 0 && u_dut.ing_alloc[alloc_port] === 1'b1) begin
      alloc_log.push_back(int'(u_dut.voq_free_cell[alloc_port*CELL_W+:CELL_W]));
    end
  end

  // An output whose credit is used up by jumbos from other inputs behind its
  // stalled sink. The last jumbo holds the output unreserved, so no first
  // cell or admission of any class fits there until the sink is released.
  // The jumbos come from the inputs from first_in on. When these take
  // every input, as at RADIX 4, the jumbo of the input under test goes
  // first and crosses whole before the others are sent, so that nothing of
  // that input is left to move when the sink is released.
  task automatic block_output(input int out, input int first_in, input int in);
    int jumbos;
    int waited;
    jumbos = EGR_CELLS / MAX_PKT_CELLS + 1;
    if (jumbos > RADIX) begin
      fail($sformatf("%0d inputs are needed to block an output", jumbos));
      return;
    end
    sink_ready[out] = 0;
    if (first_in + jumbos > RADIX) first_in = RADIX - jumbos;
    if (in >= first_in && in < first_in + jumbos) begin
      send(in, MAX_PKT_BYTES, out, 0, -1, 0);
      waited = 0;
      while (u_sb.crossed[u_sb.key_of(in, out, 0, 0)] < MAX_PKT_CELLS && waited < 40000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 40000) fail($sformatf("the jumbo of input %0d did not cross", in));
    end
    for (int k = 0; k < jumbos; k++) begin
      if (first_in + k != in) send(first_in + k, MAX_PKT_BYTES, out, 0, -1, 0);
    end
    waited = 0;
    while (!(u_dut.seq_col_hold_valid[out] === 1'b1
        && u_dut.seq_col_room0[out*CRED_W+:CRED_W] < MAX_PKT_CELLS) && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 40000) fail($sformatf("output %0d was not blocked by its jumbos", out));
    $display("tb: cycle %0d: output %0d blocked, %0d credits and a hold", cycle, out,
             u_dut.seq_col_room0[out*CRED_W+:CRED_W]);
  endtask

  // Errors in one memory of one input. The damaged entry belongs to a packet
  // that waits at the input behind a blocked output, so it is read only after
  // the flip. A double-bit error reinitializes the input and loses only what
  // it held, a single-bit one is corrected and counted.
  task automatic test_ecc_memory();
    int in;
    int out;
    int other;
    int mem;
    int target;
    int reads;
    int cls_uc;
    int cls_mc;
    int waited;
    int first_uc[ECC_UNICAST];
    int first_mc[ECC_MULTICAST];
    int cells;
    int uc_cells;
    int admissions_before;
    int deq_before;
    int rx_before;
    bit double_error;
    bit every_entry;
    int log_mem;
    bit egr_err_must;
    bit egr_err_may;
    logic [31:0] data;
    logic [31:0] irq_expected;
    max_cycles = 600000;
    in = 1;
    out = 2;
    other = 3;
    cls_uc = 1 % NUM_CLASSES;
    cls_mc = 2 % NUM_CLASSES;
    double_error = $test$plusargs("double");
    every_entry = $test$plusargs("every_entry");
    if (!$value$plusargs("uc_cells=%d", uc_cells)) uc_cells = 3;
    if (!$value$plusargs("mem=%d", mem)) mem = MEM_LINK;
    if ($bits(u_dut.voq_free_cell) != RADIX * CELL_W)
      fail("free cell bus is not log2(ING_CELLS) wide");
    reg_write(REG_IRQ_ENABLE, 32'h3f);
    write_group(7, (1 << out) | (1 << other));
    block_output(out, RADIX - (EGR_CELLS / MAX_PKT_CELLS + 1), in);

    // Other inputs send to the blocked output and to the input under test.
    // These are the inputs below the blocking jumbos, or every input but
    // two when the jumbos take all of them.
    for (int p = 0; p < RADIX; p++) begin
      if (p == in || p == out) continue;
      if (RADIX > EGR_CELLS / MAX_PKT_CELLS + 1 && p >= RADIX - (EGR_CELLS / MAX_PKT_CELLS + 1))
        continue;
      send(p, 2 * CELL_BYTES, out, 0, -1, 2);
      send(p, 2 * CELL_BYTES, in, 1 % NUM_CLASSES, -1, 2);
      send(p, 3 * CELL_BYTES, 256 + 7, cls_mc, -1, 2);
    end

    // Packets that wait at the input: unicast of one class in one queue, so
    // the later ones wait for a length slot, and multicast of one class
    alloc_port = in;
    admissions_before = adm_inputs[in];
    deq_before = deq_cells[in];
    cells = 0;
    for (int k = 0; k < ECC_UNICAST; k++) begin
      first_uc[k] = cells;
      send(in, uc_cells * CELL_BYTES, out, cls_uc, -1, 2);
      cells += uc_cells;
      if (k < ECC_MULTICAST) begin
        first_mc[k] = cells;
        send(in, 2 * CELL_BYTES, 256 + 7, cls_mc, -1, 2);
        cells += 2;
      end
    end
    while (src_backlog[in] + feed_q[in].size() != 0) @(posedge clk);
    repeat (4 * CELL_BEATS) @(posedge clk);
    if (alloc_log.size() != cells) begin
      fail($sformatf("input %0d allocated %0d cells for %0d", in, alloc_log.size(), cells));
      finish_test();
    end
    for (int k = 0; k < ECC_UNICAST; k++) first_uc[k] = alloc_log[first_uc[k]];
    for (int k = 0; k < ECC_MULTICAST; k++) first_mc[k] = alloc_log[first_mc[k]];
    alloc_port = -1;
    if (deq_cells[in] != deq_before || adm_inputs[in] != admissions_before)
      fail("a packet of the input left before the flip, the case is not reached");

    // The first cell of the first packet carries the cell link and header
    // read when it is sent. The packet link of the third packet is read when
    // a length slot frees, and the multicast record of the second packet
    // when it becomes a lane candidate. The next link of the first multicast
    // packet is read at its admission.
    case (mem)
      MEM_LINK, MEM_HDR: target = first_uc[0];
      MEM_PKT_NEXT, MEM_PKT_LEN: target = first_uc[2];
      MEM_MC_REC: target = first_mc[1];
      MEM_MC_NEXT: target = first_mc[0];
      default: begin
        fail($sformatf("no error case for memory %0d", mem));
        finish_test();
      end
    endcase
    reg_write(REG_IRQ_RAW, 32'h3f);
    reg_write(REG_ECC_CORR_LOG, 1 << 31);
    reg_write(REG_ECC_UNCORR_LOG, 1 << 31);
    if (mem == MEM_HDR && double_error && !every_entry)
      if (u_sb.mark_header_error(in, out, cls_uc, 0, 0) < 0)
        fail("no packet waits for the header error");
    if (every_entry) begin
      inject_all(in, mem, memory_depth(mem), double_error);
      $display("tb: cycle %0d: %s errors in every entry of memory %0d at input %0d", cycle,
               double_error ? "double-bit" : "single-bit", mem, in);
    end else begin
      inject_entry(in, mem, target, double_error);
      $display("tb: cycle %0d: %s error in entry %0d of memory %0d at input %0d", cycle,
               double_error ? "double-bit" : "single-bit", target, mem, in);
    end

    // Release the output. A jumbo starts to arrive at the input when its
    // first packet moves, so that it is still arriving when the input is
    // reinitialized.
    sink_ready[out] = 100;
    waited = 0;
    while (deq_cells[in] == deq_before && adm_inputs[in] == admissions_before && waited < 50000) begin
      @(posedge clk);
      waited++;
    end
    send(in, MAX_PKT_BYTES, 0, 0, -1, 0);
    if (double_error) begin
      waited = 0;
      while (reinit_pulses[in] == 0 && waited < 50000) begin
        @(posedge clk);
        waited++;
      end
      if (reinit_pulses[in] == 0) fail($sformatf("input %0d was not reinitialized", in));
      $display("tb: cycle %0d: input %0d reinitialized, FLUSH_CELLS expected %0d to %0d", cycle,
               in, u_sb.flush_cells[in] - u_sb.flush_slack[in], u_sb.flush_cells[in]);
      if (src_backlog[in] == 0) fail("the jumbo had arrived before the reinitialization");
    end
    drain(100000);

    // With 2-cell packets and a broken link, the first packet is sent once
    // more in the drain and so is whole, with ERR, at the output
    if ($test$plusargs("drain_whole") && u_sb.drain_err_drops == 0)
      fail("no whole packet got a cell sent in the drain, the case is not reached");

    // The log names the memory and the entry, and only the expected
    // interrupt is raised
    log_mem = ecc_mem_code(mem);
    reg_read(double_error ? REG_ECC_UNCORR_LOG : REG_ECC_CORR_LOG, data);
    if (data[31] !== 1'b1 || data[26:24] !== log_mem || data[22:16] !== in
        || (data[10:0] !== target && !every_entry)) begin
      fail(
          $sformatf(
          "ECC log reads 0x%08h, expected memory %0d input %0d entry %0d", data, log_mem, in, target
          ));
    end
    reg_read(double_error ? REG_ECC_CORR_LOG : REG_ECC_UNCORR_LOG, data);
    if (data[31] !== 1'b0) fail($sformatf("the other ECC log reads 0x%08h", data));
    // EGR_ERR comes with a packet dropped at an output for a broken header
    // or for a cell sent in the drain
    irq_expected = double_error ? 32'h4 : 32'h1;
    u_sb.egr_err_irq(egr_err_must, egr_err_may);
    if (egr_err_must) irq_expected |= 32'h20;
    reg_read(REG_IRQ_RAW, data);
    if (egr_err_may && !egr_err_must) data[5] = 1'b0;
    if (data !== irq_expected)
      fail($sformatf("IRQ_RAW reads 0x%08h, expected 0x%08h", data, irq_expected));
    if (irq !== 1'b1) fail("irq low after a memory error");
    // A packet length is read when it goes to the tile and again when the
    // first cell is sent. Every other entry is read once, and a double-bit
    // error masks the input before the second read.
    reads = mem == MEM_PKT_LEN && !double_error ? 2 : 1;
    if (every_entry) u_sb.expect_ecc(in, double_error, 1, 2 * ING_CELLS);
    else u_sb.expect_ecc(in, double_error, reads, reads);
    for (int p = 0; p < RADIX; p++) begin
      if (reinit_pulses[p] != (p == in && double_error ? 1 : 0))
        fail($sformatf("input %0d reinitialized %0d times", p, reinit_pulses[p]));
    end

    // The input carries traffic again
    rx_before = u_sb.rx_pkts[in];
    both_ways(in, 2 * RADIX);
    for (int k = 0; k < 4; k++) send(in, 3 * CELL_BYTES, 256 + 7, k % NUM_CLASSES, -1, 2);
    drain(200000);
    if (u_sb.rx_pkts[in] - rx_before != 2 * RADIX + 4)
      fail($sformatf(
           "input %0d accepted %0d of %0d packets after the error",
           in,
           u_sb.rx_pkts[in] - rx_before,
           2 * RADIX + 4
           ));
    finish_test();
  endtask

  // Corrected errors in two memories found in one cycle are both counted
  int ecc_corr_sum [RADIX];
  int ecc_corr_peak[RADIX];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < RADIX; p++) begin
        ecc_corr_sum[p]  = 0;
        ecc_corr_peak[p] = 0;
      end
    end else begin
      for (int p = 0; p < RADIX; p++) begin
        int count;
        count = int'(u_dut.voq_ecc_corr_cnt[p*3+:3]);
        ecc_corr_sum[p] += count;
        if (count > ecc_corr_peak[p]) ecc_corr_peak[p] = count;
      end
    end
  end

  task automatic test_ecc_two();
    int in;
    int out;
    int deq_before;
    int sent;
    max_cycles = 400000;
    in = 1;
    out = 2;
    fill_egress(in, out);
    for (int k = 0; k < 10; k++) send(in, 4 * CELL_BYTES, out, k % NUM_CLASSES, -1, 2);
    while (!sources_idle()) @(posedge clk);
    repeat (50 * CELL_BEATS) @(posedge clk);
    deq_before = deq_cells[in];
    inject_all(in, MEM_DATA, memory_depth(MEM_DATA), 0);
    inject_all(in, MEM_LINK, memory_depth(MEM_LINK), 0);
    inject_all(in, MEM_HDR, memory_depth(MEM_HDR), 0);
    inject_all(in, MEM_PKT_NEXT, memory_depth(MEM_PKT_NEXT), 0);
    inject_all(in, MEM_PKT_LEN, memory_depth(MEM_PKT_LEN), 0);
    sink_ready[out] = 100;
    drain(100000);
    $display("tb: input %0d reported %0d corrected errors, at most %0d in one cycle", in,
             ecc_corr_sum[in], ecc_corr_peak[in]);
    if (ecc_corr_peak[in] < 2) fail("no cycle found two corrected errors, the case is not reached");

    // Each full cell sent reads four data words and its header at least
    sent = deq_cells[in] - deq_before;
    if (ecc_corr_sum[in] < sent * (CELL_BEATS / 2 + 1)) begin
      fail($sformatf("%0d corrected errors reported for %0d cells sent", ecc_corr_sum[in], sent));
    end
    u_sb.expect_ecc(in, 0, ecc_corr_sum[in], ecc_corr_sum[in]);
    finish_test();
  endtask

  task automatic run_test();
    case (test_name)
      "random": test_random();
      "drops": test_drops();
      "latency": test_latency();
      "throughput": test_throughput();
      "fairness": test_fairness();
      "jumbo_hold": test_jumbo_hold();
      "b2b_flow": test_b2b_flow();
      "b2b_64": test_b2b_64();
      "regs": test_regs();
      "reset_mid": test_reset_mid();
      "multicast": test_multicast();
      "port_disable": test_port_disable();
      "ecc": test_ecc();
      "port_disable_load": test_port_disable_load();
      "disable_jumbo": test_disable_jumbo();
      "disable_arriving": test_disable_arriving();
      "disable_mc_member": test_disable_mc_member();
      "disable_mc_only": test_disable_mc_only();
      "disable_mc_stream": test_disable_mc_stream();
      "ecc_memory": test_ecc_memory();
      "ecc_two": test_ecc_two();
      "occupancy_b2b": test_occupancy_b2b();
      default: run_case();
    endcase
  endtask

  // Further top-level cases, in their own file
  `include "tb_top_cases.svh"
  `include "tb_top_rule_cases.svh"

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    for (int p = 0; p < RADIX; p++) sink_ready[p] = 100;
    active_en  = '1;
    max_cycles = 0;
    $display(
        "tb: test %s seed %0d RADIX %0d DATA_W %0d CELL_BEATS %0d NUM_CLASSES %0d ITERATIONS %0d",
        test_name, seed, RADIX, DATA_W, CELL_BEATS, NUM_CLASSES, ITERATIONS);
    $display("tb: ING_CELLS %0d EGR_CELLS %0d MAX_PKT_BYTES %0d (%0d cells of %0d bytes)",
             ING_CELLS, EGR_CELLS, MAX_PKT_BYTES, MAX_PKT_CELLS, CELL_BYTES);
    do_reset(10);
    run_test();
  end

endmodule
