// Synthesized RADIX 8 netlist: start from unknown state, then unicast traffic
module tb_netlist;

  // The netlist has no parameters, so these are the build's
  localparam RADIX = 8;
  localparam DATA_W = 128;
  localparam NUM_CLASSES = 4;
  localparam BEAT_BYTES = DATA_W / 8;
  localparam RESET_CYCLES = 16;
  localparam WATCH_CYCLES = 200;
  localparam logic [31:0] ID_VALUE = 32'h5842_0100;

  int   packets_per_input = 12;
  int   max_bytes = 1024;
  int   seed = 1;
  int   timeout_cycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic unknown_inputs = 1'b1;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  task automatic fail(input string text);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, text);
  endtask

  // Ports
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

  // Stimulus, with every data input unknown until the first packet
  wire [RADIX-1:0] src_tvalid;
  wire [RADIX*DATA_W-1:0] src_tdata;
  wire [RADIX*DATA_W/8-1:0] src_tkeep;
  wire [RADIX-1:0] src_tlast;
  wire [RADIX*9-1:0] src_tdest;
  wire [RADIX*3-1:0] src_tuser;
  wire apb_psel;
  wire apb_penable;
  wire apb_pwrite;
  wire [15:0] apb_paddr;
  wire [31:0] apb_pwdata;
  wire [3:0] apb_pstrb;
  wire [2:0] apb_pprot;

  assign s_axis_tvalid = src_tvalid;
  assign s_axis_tdata = unknown_inputs ? 'x : src_tdata;
  assign s_axis_tkeep = unknown_inputs ? 'x : src_tkeep;
  assign s_axis_tlast = unknown_inputs ? 'x : src_tlast;
  assign s_axis_tdest = unknown_inputs ? 'x : src_tdest;
  assign s_axis_tuser = unknown_inputs ? 'x : src_tuser;
  assign psel = apb_psel;
  assign penable = unknown_inputs ? 1'b0 : apb_penable;
  assign pwrite = unknown_inputs ? 1'bx : apb_pwrite;
  assign paddr = unknown_inputs ? 'x : apb_paddr;
  assign pwdata = unknown_inputs ? 'x : apb_pwdata;
  assign pstrb = unknown_inputs ? 'x : apb_pstrb;
  assign pprot = unknown_inputs ? 'x : apb_pprot;

  sxb_top u_dut (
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

  sxb_apb_master u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .paddr(apb_paddr),
      .pwdata(apb_pwdata),
      .pstrb(apb_pstrb),
      .pprot(apb_pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  int sink_errors[RADIX];

  for (genvar p = 0; p < RADIX; p++) begin : g_port
    sxb_axis_source #(
        .DATA_W(DATA_W)
    ) u_src (
        .clk(clk),
        .rst_n(rst_n),
        .tvalid(src_tvalid[p]),
        .tready(s_axis_tready[p]),
        .tdata(src_tdata[p*DATA_W+:DATA_W]),
        .tkeep(src_tkeep[p*BEAT_BYTES+:BEAT_BYTES]),
        .tlast(src_tlast[p]),
        .tdest(src_tdest[p*9+:9]),
        .tuser(src_tuser[p*3+:3])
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

    always @(posedge clk) sink_errors[p] = u_snk.errors;
  end

  // Every control output known from the first edge after reset on
  always @(posedge clk) begin
    if (rst_n && cycle > RESET_CYCLES + 2) begin
      if ($isunknown(s_axis_tready)) fail($sformatf("s_axis_tready %b", s_axis_tready));
      if ($isunknown(m_axis_tvalid)) fail($sformatf("m_axis_tvalid %b", m_axis_tvalid));
      if ($isunknown(pready)) fail($sformatf("pready %b", pready));
      if ($isunknown(pslverr)) fail($sformatf("pslverr %b", pslverr));
      if ($isunknown(irq)) fail($sformatf("irq %b", irq));
      for (int p = 0; p < RADIX; p++) begin
        if (m_axis_tvalid[p] === 1'b1 && $isunknown(
                {m_axis_tlast[p], m_axis_tkeep[p*BEAT_BYTES+:BEAT_BYTES], m_axis_tdest[p*8+:8],
                 m_axis_tuser[p*4+:4]}
            )) begin
          fail($sformatf("output %0d: unknown control field with TVALID", p));
        end
      end
    end
  end

  // Packets as they enter, by input, output and class
  typedef struct {
    int bytes;
    logic [DATA_W-1:0] beats[$];
  } packet_t;

  packet_t expected[RADIX][RADIX][NUM_CLASSES][$];
  packet_t arriving[RADIX];
  packet_t leaving[RADIX];
  int arriving_dest[RADIX];
  int arriving_class[RADIX];
  int arriving_first[RADIX];
  int leaving_first[RADIX];
  int sent = 0;
  int received = 0;

  function automatic logic [DATA_W-1:0] masked(input logic [DATA_W-1:0] data,
                                               input logic [BEAT_BYTES-1:0] keep);
    for (int b = 0; b < BEAT_BYTES; b++) if (!keep[b]) data[b*8+:8] = '0;
    return data;
  endfunction

  function automatic int kept_bytes(input logic [BEAT_BYTES-1:0] keep);
    int count = 0;
    for (int b = 0; b < BEAT_BYTES; b++) count += keep[b];
    return count;
  endfunction

  initial begin
    for (int p = 0; p < RADIX; p++) begin
      arriving_first[p] = 1;
      leaving_first[p]  = 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < RADIX; p++) begin
        if (s_axis_tvalid[p] === 1'b1 && s_axis_tready[p] === 1'b1) begin
          if (arriving_first[p]) begin
            arriving[p].bytes = 0;
            arriving[p].beats.delete();
            arriving_dest[p]  = int'(s_axis_tdest[p*9+:9]);
            arriving_class[p] = int'(s_axis_tuser[p*3+:3]);
          end
          arriving[p].bytes += kept_bytes(s_axis_tkeep[p*BEAT_BYTES+:BEAT_BYTES]);
          arriving[p].beats.push_back(
              masked(s_axis_tdata[p*DATA_W+:DATA_W], s_axis_tkeep[p*BEAT_BYTES+:BEAT_BYTES]));
          arriving_first[p] = s_axis_tlast[p];
          if (s_axis_tlast[p]) begin
            expected[p][arriving_dest[p]][arriving_class[p]].push_back(arriving[p]);
            sent++;
          end
        end

        if (m_axis_tvalid[p] === 1'b1 && m_axis_tready[p] === 1'b1) begin
          if (leaving_first[p]) begin
            leaving[p].bytes = 0;
            leaving[p].beats.delete();
          end
          leaving[p].bytes += kept_bytes(m_axis_tkeep[p*BEAT_BYTES+:BEAT_BYTES]);
          leaving[p].beats.push_back(
              masked(m_axis_tdata[p*DATA_W+:DATA_W], m_axis_tkeep[p*BEAT_BYTES+:BEAT_BYTES]));
          leaving_first[p] = m_axis_tlast[p];
          if (m_axis_tlast[p]) check_packet(p);
        end
      end
    end
  end

  task automatic check_packet(input int out);
    int source = int'(m_axis_tdest[out*8+:8]);
    int cls = int'(m_axis_tuser[out*4+:3]);
    packet_t want;
    bit same;
    received++;
    if (source >= RADIX || cls >= NUM_CLASSES) begin
      fail($sformatf("output %0d: packet from input %0d class %0d", out, source, cls));
      return;
    end
    if (expected[source][out][cls].size() == 0) begin
      fail($sformatf("output %0d: packet from input %0d class %0d not sent", out, source, cls));
      return;
    end
    want = expected[source][out][cls].pop_front();
    same = want.bytes == leaving[out].bytes && want.beats.size() == leaving[out].beats.size();
    for (int b = 0; same && b < want.beats.size(); b++)
      same = want.beats[b] === leaving[out].beats[b];
    if (!same) begin
      fail($sformatf(
           "output %0d: packet from input %0d class %0d differs (%0d bytes, %0d sent)",
           out,
           source,
           cls,
           leaving[out].bytes,
           want.bytes
           ));
    end
  endtask

  function automatic int outstanding();
    int count = 0;
    for (int i = 0; i < RADIX; i++)
    for (int o = 0; o < RADIX; o++)
    for (int c = 0; c < NUM_CLASSES; c++) count += expected[i][o][c].size();
    return count;
  endfunction

  function automatic int source_pending();
    int count = 0;
    for (int p = 0; p < RADIX; p++) count += (src_tvalid[p] === 1'b1);
    return count;
  endfunction

  initial begin
    logic [31:0] data;
    bit err;
    int rng;
    int bytes;
    int waited;
    bit start_unknown;

    void'($value$plusargs("pkts=%d", packets_per_input));
    void'($value$plusargs("seed=%d", seed));
    rng = seed;

    // Two clocks from unknown state before the reset, then idle handshakes
    // and unknown data through the reset and after it
    repeat (2) @(negedge clk);
    start_unknown = $isunknown({s_axis_tready, m_axis_tvalid, pready, pslverr, irq});
    if (!start_unknown) fail("control outputs known before the reset, so the start is not unknown");
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    repeat (WATCH_CYCLES) @(posedge clk);
    unknown_inputs = 1'b0;

    u_apb.read(16'h0000, data, err);
    if (err || data !== ID_VALUE) fail($sformatf("ID reads %h, error %0d", data, err));

    for (int p = 0; p < RADIX; p++) begin
      g_port_configure(p);
    end
    for (int n = 0; n < packets_per_input; n++) begin
      for (int p = 0; p < RADIX; p++) begin
        rng   = $urandom(rng + n * RADIX + p);
        bytes = 64 + ($urandom(rng) % (max_bytes - 63));
        push_packet(p, n * RADIX + p, bytes, $urandom(rng + 1) % RADIX, $urandom(rng + 2
                    ) % NUM_CLASSES);
      end
    end

    waited = 0;
    while ((received < RADIX * packets_per_input || outstanding() != 0) && waited < timeout_cycles) begin
      @(posedge clk);
      waited++;
    end

    if (received != RADIX * packets_per_input) begin
      fail($sformatf("%0d of %0d packets delivered", received, RADIX * packets_per_input));
    end
    if (outstanding() != 0) fail($sformatf("%0d packets not delivered", outstanding()));
    for (int p = 0; p < RADIX; p++) begin
      if (sink_errors[p] != 0) fail($sformatf("sink %0d: %0d protocol errors", p, sink_errors[p]));
    end

    $display(
        "netlist: control outputs %s before reset, %0d packets sent, %0d delivered, %0d cycles",
        start_unknown ? "unknown" : "known", sent, received, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  task automatic g_port_configure(input int p);
    case (p)
      0: begin
        g_port[0].u_src.configure(seed, 10);
        g_port[0].u_snk.configure(seed, 80, 0);
      end
      1: begin
        g_port[1].u_src.configure(seed, 10);
        g_port[1].u_snk.configure(seed, 80, 1);
      end
      2: begin
        g_port[2].u_src.configure(seed, 10);
        g_port[2].u_snk.configure(seed, 80, 2);
      end
      3: begin
        g_port[3].u_src.configure(seed, 10);
        g_port[3].u_snk.configure(seed, 80, 3);
      end
      4: begin
        g_port[4].u_src.configure(seed, 10);
        g_port[4].u_snk.configure(seed, 80, 4);
      end
      5: begin
        g_port[5].u_src.configure(seed, 10);
        g_port[5].u_snk.configure(seed, 80, 5);
      end
      6: begin
        g_port[6].u_src.configure(seed, 10);
        g_port[6].u_snk.configure(seed, 80, 6);
      end
      default: begin
        g_port[7].u_src.configure(seed, 10);
        g_port[7].u_snk.configure(seed, 80, 7);
      end
    endcase
  endtask

  task automatic push_packet(input int p, input int id, input int bytes, input int dest,
                             input int cls);
    case (p)
      0: g_port[0].u_src.push(id, bytes, dest, cls, -1, 0);
      1: g_port[1].u_src.push(id, bytes, dest, cls, -1, 0);
      2: g_port[2].u_src.push(id, bytes, dest, cls, -1, 0);
      3: g_port[3].u_src.push(id, bytes, dest, cls, -1, 0);
      4: g_port[4].u_src.push(id, bytes, dest, cls, -1, 0);
      5: g_port[5].u_src.push(id, bytes, dest, cls, -1, 0);
      6: g_port[6].u_src.push(id, bytes, dest, cls, -1, 0);
      default: g_port[7].u_src.push(id, bytes, dest, cls, -1, 0);
    endcase
  endtask

endmodule
