// Register block unit test, checked against a model written from the register specification

module tb_csr #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216
);

  localparam ING_CNT_W = $clog2(ING_CELLS + 1);
  localparam CELL_BYTES = CELL_BEATS * DATA_W / 8;
  localparam MAX_PKT_CELLS = (MAX_PKT_BYTES + CELL_BYTES - 1) / CELL_BYTES;
  localparam SNAP = 2 * ITERATIONS - 1;
  localparam COPIES = (RADIX + 7) / 8;
  localparam MAX_WAITS = 4;
  localparam WATCHDOG_CYCLES = 2000000;

  // Register map, written out from the specification
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_CONFIG0 = 16'h0004;
  localparam logic [15:0] A_CONFIG1 = 16'h0008;
  localparam logic [15:0] A_CONFIG2 = 16'h000C;
  localparam logic [15:0] A_CTRL = 16'h0010;
  localparam logic [15:0] A_STATUS = 16'h0014;
  localparam logic [15:0] A_IRQ_RAW = 16'h0020;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0028;
  localparam logic [15:0] A_GRP_INDEX = 16'h0030;
  localparam logic [15:0] A_GRP_CTRL = 16'h0034;
  localparam logic [15:0] A_GRP_DATA = 16'h0040;
  localparam logic [15:0] A_PORT_EN = 16'h0080;
  localparam logic [15:0] A_PORT_EN_ACTIVE = 16'h0090;
  localparam logic [15:0] A_FLUSH_DONE = 16'h00A0;
  localparam logic [15:0] A_WEIGHT = 16'h00C0;
  localparam logic [15:0] A_THRESH = 16'h00E0;
  localparam logic [15:0] A_CORR_LOG = 16'h0100;
  localparam logic [15:0] A_UNCORR_LOG = 16'h0104;
  localparam logic [15:0] A_DROP_LOG = 16'h0108;
  localparam logic [15:0] A_STATS = 16'h1000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  // Sequencer side
  logic seq_cfg_apply;
  logic seq_grp_rd = 1'b0;
  logic [7:0] seq_grp_idx = '0;
  wire [RADIX-1:0] csr_port_en;
  wire [COPIES*RADIX-1:0] csr_port_en_copy;
  wire [NUM_CLASSES*8-1:0] csr_weight;
  wire [NUM_CLASSES*ING_CNT_W-1:0] csr_thresh;
  // The group vector itself stays inside the register block
  wire [255:0] csr_grp_live = dut.csr_grp_live;
  wire [RADIX-1:0] csr_grp_members;

  // Events
  logic [RADIX-1:0] ing_rx_pkt = '0;
  logic [RADIX-1:0] ing_drop = '0;
  logic [RADIX*4-1:0] ing_drop_rsn = '0;
  logic [RADIX-1:0] egr_tx_pkt = '0;
  logic [RADIX-1:0] egr_err_drop = '0;
  logic [RADIX-1:0] egr_discard = '0;
  logic [RADIX-1:0] voq_flush_valid = '0;
  logic [RADIX*ING_CNT_W-1:0] voq_flush_cells = '0;
  logic [RADIX-1:0] voq_mc_retire = '0;
  logic [RADIX*3-1:0] voq_ecc_corr_cnt = '0;
  logic [RADIX*3-1:0] voq_ecc_corr_mem = '0;
  logic [RADIX*11-1:0] voq_ecc_corr_addr = '0;
  logic [RADIX*3-1:0] voq_ecc_uncorr_cnt = '0;
  logic [RADIX*3-1:0] voq_ecc_uncorr_mem = '0;
  logic [RADIX*11-1:0] voq_ecc_uncorr_addr = '0;
  logic [RADIX-1:0] voq_reinit_req = '0;
  logic [RADIX-1:0] seq_reinit = '0;
  logic [RADIX-1:0] seq_flush_done = '0;

  sxb_csr #(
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
      .irq(irq),
      .seq_cfg_apply(seq_cfg_apply),
      .csr_port_en(csr_port_en),
      .csr_weight(csr_weight),
      .csr_thresh(csr_thresh),
      .csr_port_en_copy(csr_port_en_copy),
      .seq_grp_rd(seq_grp_rd),
      .seq_grp_idx(seq_grp_idx),
      .csr_grp_members(csr_grp_members),
      .ing_rx_pkt(ing_rx_pkt),
      .ing_drop(ing_drop),
      .ing_drop_rsn(ing_drop_rsn),
      .egr_tx_pkt(egr_tx_pkt),
      .egr_err_drop(egr_err_drop),
      .egr_discard(egr_discard),
      .voq_flush_valid(voq_flush_valid),
      .voq_flush_cells(voq_flush_cells),
      .voq_mc_retire(voq_mc_retire),
      .voq_ecc_corr_cnt(voq_ecc_corr_cnt),
      .voq_ecc_corr_mem(voq_ecc_corr_mem),
      .voq_ecc_corr_addr(voq_ecc_corr_addr),
      .voq_ecc_uncorr_cnt(voq_ecc_uncorr_cnt),
      .voq_ecc_uncorr_mem(voq_ecc_uncorr_mem),
      .voq_ecc_uncorr_addr(voq_ecc_uncorr_addr),
      .voq_reinit_req(voq_reinit_req),
      .seq_reinit(seq_reinit),
      .seq_flush_done(seq_flush_done)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check32(input string what, input logic [31:0] got, input logic [31:0] expected);
    checks++;
    if (got !== expected) fail($sformatf("%s: got %08h, expected %08h", what, got, expected));
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Round phase and apply strobe, as the sequencer makes them
  int phase = 0;
  bit seq_read_busy = 1'b0;
  bit seq_read_random = 1'b0;
  int seq_read_index = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= 0;
    else phase <= (phase + 1) % CELL_BEATS;
  end

  bit apply_hold = 1'b0;

  assign seq_cfg_apply = rst_n && (phase == SNAP) && !apply_hold;

  // Software model of the registers
  logic [RADIX-1:0] m_port_en_shadow;
  logic [RADIX-1:0] m_port_en_active;
  logic [7:0] m_weight_shadow[NUM_CLASSES];
  logic [7:0] m_weight_active[NUM_CLASSES];
  logic [9:0] m_thresh_shadow[NUM_CLASSES];
  int m_thresh_active[NUM_CLASSES];
  bit m_apply_pending;
  logic [RADIX-1:0] m_table[256];
  bit m_table_valid[256];
  bit m_grp_write_pending;
  logic [7:0] m_grp_write_index;
  logic [RADIX-1:0] m_grp_write_data;
  logic [31:0] m_count[RADIX][16];
  logic [5:0] m_irq_raw;
  logic [5:0] m_irq_enable;
  int quiet_cycles = 0;
  logic [31:0] m_corr_log;
  logic [31:0] m_uncorr_log;
  logic [31:0] m_drop_log;
  logic [RADIX-1:0] m_flush_done;
  logic [RADIX-1:0] m_reinit_owed;
  longint m_apply_cycle;

  // A port's flush runs from the apply that disables it until FLUSH_DONE is
  // set for it, which is the second cycle after the sequencer's done strobe.
  // An enable applied meanwhile is held.
  bit m_flush_running[RADIX];
  longint m_flush_over[RADIX];
  logic [RADIX-1:0] m_enable_held;

  function automatic bit model_flush_running(input int p, input longint at);
    return m_flush_running[p] && (m_flush_over[p] < 0 || m_flush_over[p] > at);
  endfunction

  function automatic int clamp_thresh(input logic [9:0] value);
    return (value > ING_CELLS) ? ING_CELLS : value;
  endfunction

  task automatic model_reset();
    m_port_en_shadow = '1;
    m_port_en_active = '1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      m_weight_shadow[c] = 8'd1;
      m_weight_active[c] = 8'd1;
      m_thresh_shadow[c] = 10'(ING_CELLS);
      m_thresh_active[c] = ING_CELLS;
    end
    m_apply_pending = 1'b0;
    for (int g = 0; g < 256; g++) m_table_valid[g] = 1'b0;
    m_grp_write_pending = 1'b0;
    for (int p = 0; p < RADIX; p++) for (int k = 0; k < 16; k++) m_count[p][k] = '0;
    m_irq_raw = '0;
    m_irq_enable = '0;
    m_corr_log = '0;
    m_uncorr_log = '0;
    m_drop_log = '0;
    m_flush_done = '0;
    m_reinit_owed = '0;
    m_apply_cycle = -1;
    for (int p = 0; p < RADIX; p++) begin
      m_flush_running[p] = 1'b0;
      m_flush_over[p] = -1;
    end
    m_enable_held = '0;
  endtask

  function automatic logic [RADIX-1:0] model_members(input int g);
    return m_table_valid[g] ? m_table[g] : '0;
  endfunction

  function automatic bit model_live(input int g);
    return |(model_members(g) & m_port_en_active);
  endfunction

  // Events and rounds into the model, at the edge the block samples them
  always @(posedge clk) begin
    if (psel || |{ing_drop, egr_err_drop, voq_ecc_corr_cnt, voq_ecc_uncorr_cnt, seq_reinit,
                  seq_flush_done})
      quiet_cycles <= 0;
    else quiet_cycles <= quiet_cycles + 1;
    if (rst_n) begin
      int first;
      for (int p = 0; p < RADIX; p++) begin
        if (ing_rx_pkt[p]) m_count[p][0]++;
        if (egr_tx_pkt[p]) m_count[p][1]++;
        if (ing_drop[p] && ing_drop_rsn[p*4+:4] >= 2 && ing_drop_rsn[p*4+:4] <= 9)
          m_count[p][ing_drop_rsn[p*4+:4]]++;
        if (voq_flush_valid[p]) m_count[p][10] += voq_flush_cells[p*ING_CNT_W+:ING_CNT_W];
        if (egr_err_drop[p]) m_count[p][11]++;
        m_count[p][12] += voq_ecc_corr_cnt[p*3+:3];
        m_count[p][13] += voq_ecc_uncorr_cnt[p*3+:3];
        if (voq_mc_retire[p]) m_count[p][14]++;
        if (egr_discard[p]) m_count[p][15]++;
        if (seq_flush_done[p]) m_flush_done[p] = 1'b1;
        if (seq_reinit[p] && (m_reinit_owed[p] || voq_reinit_req[p])) m_irq_raw[2] = 1'b1;
        m_reinit_owed[p] = (m_reinit_owed[p] && !seq_reinit[p]) || voq_reinit_req[p];
        if (voq_ecc_uncorr_cnt[p*3+:3] != 0 && voq_ecc_uncorr_mem[p*3+:3] == 3'd0)
          m_irq_raw[1] = 1'b1;
      end
      if (|voq_ecc_corr_cnt) m_irq_raw[0] = 1'b1;
      if (|ing_drop) m_irq_raw[3] = 1'b1;
      if (|seq_flush_done) m_irq_raw[4] = 1'b1;
      if (|egr_err_drop) m_irq_raw[5] = 1'b1;

      first = -1;
      for (int p = RADIX - 1; p >= 0; p--) if (voq_ecc_corr_cnt[p*3+:3] != 0) first = p;
      if (first >= 0)
        m_corr_log = 32'h8000_0000 | (32'(voq_ecc_corr_mem[first*3+:3]) << 24) |
            (32'(first) << 16) | 32'(voq_ecc_corr_addr[first*11+:11]);
      first = -1;
      for (int p = RADIX - 1; p >= 0; p--) if (voq_ecc_uncorr_cnt[p*3+:3] != 0) first = p;
      if (first >= 0)
        m_uncorr_log = 32'h8000_0000 | (32'(voq_ecc_uncorr_mem[first*3+:3]) << 24) |
            (32'(first) << 16) | 32'(voq_ecc_uncorr_addr[first*11+:11]);
      first = -1;
      for (int p = RADIX - 1; p >= 0; p--) if (ing_drop[p]) first = p;
      if (first >= 0)
        m_drop_log = 32'h8000_0000 | (32'(first) << 16) | 32'(ing_drop_rsn[first*4+:4]);

      if (seq_cfg_apply && m_grp_write_pending) begin
        m_table[m_grp_write_index] = m_grp_write_data;
        m_table_valid[m_grp_write_index] = 1'b1;
        m_grp_write_pending = 1'b0;
      end

      // Enables, held enables and flushes
      for (int p = 0; p < RADIX; p++) begin
        if (seq_flush_done[p] && model_flush_running(p, cycle) && m_flush_over[p] < 0)
          m_flush_over[p] = cycle + 2;
      end
      if (seq_cfg_apply) begin
        for (int p = 0; p < RADIX; p++) begin
          automatic bit running = model_flush_running(p, cycle);
          if (m_apply_pending) begin
            m_enable_held[p] = m_port_en_shadow[p] && running;
            if (m_port_en_active[p] && !m_port_en_shadow[p]) begin
              m_flush_running[p] = 1'b1;
              m_flush_over[p] = -1;
            end
            m_port_en_active[p] = m_port_en_shadow[p] && !running;
          end else if (m_enable_held[p] && !running) begin
            m_port_en_active[p] = 1'b1;
            m_enable_held[p] = 1'b0;
          end
        end
      end

      if (seq_cfg_apply && m_apply_pending) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          m_weight_active[c] = m_weight_shadow[c];
          m_thresh_active[c] = clamp_thresh(m_thresh_shadow[c]);
        end
        m_apply_pending = 1'b0;
        m_apply_cycle   = cycle;
      end
    end
  end

  // Active configuration and group reads against the model
  logic seq_rd_prev = 1'b0;
  logic [7:0] seq_idx_prev;
  always @(negedge clk) begin
    if (rst_n) begin
      checks++;
      if (csr_port_en !== m_port_en_active)
        fail($sformatf("csr_port_en %h, expected %h", csr_port_en, m_port_en_active));
      for (int c = 0; c < COPIES; c++) begin
        if (csr_port_en_copy[c*RADIX+:RADIX] !== m_port_en_active)
          fail($sformatf(
               "csr_port_en_copy %0d %h, expected %h",
               c,
               csr_port_en_copy[c*RADIX+:RADIX],
               m_port_en_active
               ));
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (csr_weight[c*8+:8] !== m_weight_active[c])
          fail($sformatf(
               "csr_weight class %0d: %0d, expected %0d", c, csr_weight[c*8+:8], m_weight_active[c]
               ));
        if (csr_thresh[c*ING_CNT_W+:ING_CNT_W] !== ING_CNT_W'(m_thresh_active[c]))
          fail($sformatf(
               "csr_thresh class %0d: %0d, expected %0d",
               c,
               csr_thresh[c*ING_CNT_W+:ING_CNT_W],
               m_thresh_active[c]
               ));
      end
      if (quiet_cycles >= 3 && irq !== |(m_irq_raw & m_irq_enable))
        fail($sformatf("irq %b with raw %b and enable %b", irq, m_irq_raw, m_irq_enable));
      if (seq_rd_prev) begin
        checks++;
        if (csr_grp_members !== model_members(seq_idx_prev))
          fail($sformatf(
               "group %0d members %h, expected %h",
               seq_idx_prev,
               csr_grp_members,
               model_members(
                   seq_idx_prev
               )
               ));
      end
    end
    // Sequencer reads never use the snapshot phase or the one after it
    seq_grp_rd = 1'b0;
    if (rst_n && (seq_read_busy || (seq_read_random && ($urandom % 3 == 0)))) begin
      int next_phase;
      next_phase = (phase + 1) % CELL_BEATS;
      if (next_phase != SNAP && next_phase != (SNAP + 1) % CELL_BEATS) begin
        seq_grp_rd  = 1'b1;
        seq_grp_idx = (seq_read_index >= 0) ? 8'(seq_read_index) : 8'($urandom);
      end
    end
    seq_rd_prev  = seq_grp_rd;
    seq_idx_prev = seq_grp_idx;
  end

  // Apply cycle that last enabled each port, disables seen, apply strobes
  longint enabled_at[RADIX];
  int disables_seen[RADIX];
  int strobes = 0;
  logic [RADIX-1:0] port_en_seen = '1;

  always @(negedge clk) begin
    if (!rst_n) port_en_seen = '1;
    else begin
      for (int p = 0; p < RADIX; p++) begin
        if (csr_port_en[p] && !port_en_seen[p]) enabled_at[p] = cycle - 1;
        if (!csr_port_en[p] && port_en_seen[p]) disables_seen[p]++;
      end
      port_en_seen = csr_port_en;
    end
  end

  always @(posedge clk) if (seq_cfg_apply) strobes <= strobes + 1;

  // APB master
  int max_waits_seen = 0;
  bit back_to_back = 1'b0;
  longint last_access_start = 0;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    if (!(back_to_back && psel)) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    last_access_start = cycle;
    waits = 0;
    while (pready !== 1'b1) begin
      waits++;
      if (waits > MAX_WAITS) begin
        fail($sformatf("access to %04h: more than %0d wait states", addr, MAX_WAITS));
        break;
      end
      @(negedge clk);
    end
    if (waits > max_waits_seen) max_waits_seen = waits;
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    if (!back_to_back) begin
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic bus_idle();
    back_to_back = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    checks++;
    if (err) fail($sformatf("read of %04h: pslverr", addr));
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, strb, unused, err);
    checks++;
    if (err) fail($sformatf("write of %04h: pslverr", addr));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    reg_read(addr, data);
    check32($sformatf("%s (%04h)", what, addr), data, expected);
  endtask

  task automatic expect_error(input bit write, input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(write, addr, data, 4'hf, rdata, err);
    checks++;
    if (!err) fail($sformatf("%s of %04h: no pslverr", write ? "write" : "read", addr));
    if (!write) check32($sformatf("errored read of %04h", addr), rdata, 32'd0);
  endtask

  // Waits until an access starting now cannot meet an apply in its next n cycles
  task automatic clear_of_apply(input int n);
    forever begin
      @(negedge clk);
      if (((SNAP - ((phase + 1) % CELL_BEATS) + CELL_BEATS) % CELL_BEATS) >= n) break;
    end
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic quiet_events();
    ing_rx_pkt = '0;
    ing_drop = '0;
    ing_drop_rsn = '0;
    egr_tx_pkt = '0;
    egr_err_drop = '0;
    egr_discard = '0;
    voq_flush_valid = '0;
    voq_flush_cells = '0;
    voq_mc_retire = '0;
    voq_ecc_corr_cnt = '0;
    voq_ecc_corr_mem = '0;
    voq_ecc_corr_addr = '0;
    voq_ecc_uncorr_cnt = '0;
    voq_ecc_uncorr_mem = '0;
    voq_ecc_uncorr_addr = '0;
    voq_reinit_req = '0;
    seq_reinit = '0;
    seq_flush_done = '0;
  endtask

  function automatic logic [31:0] port_word(input logic [RADIX-1:0] bits, input int k);
    logic [127:0] wide;
    wide = 128'(bits);
    return wide[k*32+:32];
  endfunction

  // Waits for n apply strobes and stops in the cycle after the last
  task automatic wait_boundaries(input int n);
    repeat (n) begin
      @(negedge clk);
      while (!seq_cfg_apply) @(negedge clk);
    end
    @(negedge clk);
  endtask

  // First apply cycle at or after cycle c, while no apply is held back
  function automatic longint boundary_at_or_after(input longint c);
    longint at_phase = (longint'(phase) + c - cycle) % CELL_BEATS;
    return c + (SNAP - at_phase + CELL_BEATS) % CELL_BEATS;
  endfunction

  // Done strobes of the given ports in the current cycle. Their flushes are
  // over in the cycle given back, when FLUSH_DONE first reads 1.
  task automatic flush_done_strobe(input logic [RADIX-1:0] ports, output longint over);
    seq_flush_done = ports;
    over = cycle + 2;
    @(negedge clk);
    seq_flush_done = '0;
  endtask

  task automatic finish_flushes();
    logic [RADIX-1:0] ports;
    longint over;
    ports = '0;
    for (int p = 0; p < RADIX; p++) ports[p] = model_flush_running(p, cycle) && m_flush_over[p] < 0;
    if (ports != '0) begin
      flush_done_strobe(ports, over);
      wait_cycles(2);
    end
  endtask

  task automatic write_enables(input logic [RADIX-1:0] enables);
    for (int k = 0; k < (RADIX + 31) / 32; k++) begin
      clear_of_apply(3);
      reg_write(A_PORT_EN + 16'(4 * k), port_word(enables, k));
    end
    m_port_en_shadow = enables;
  endtask

  task automatic request_apply();
    clear_of_apply(3);
    reg_write(A_CTRL, 32'h1);
    m_apply_pending = 1'b1;
  endtask

  task automatic apply_enables(input logic [RADIX-1:0] enables, output longint at);
    write_enables(enables);
    request_apply();
    while (m_apply_pending) @(negedge clk);
    at = m_apply_cycle;
  endtask

  task automatic clear_flush_done(input int p);
    reg_write(A_FLUSH_DONE + 16'(4 * (p / 32)), 32'h1 << (p % 32));
    m_flush_done[p] = 1'b0;
  endtask

  task automatic expect_port_active(input int p, input bit value, input string what);
    logic [31:0] data;
    clear_of_apply(3);
    reg_read(A_PORT_EN_ACTIVE + 16'(4 * (p / 32)), data);
    checks++;
    if (data[p%32] !== value || csr_port_en[p] !== value)
      fail($sformatf(
           "%s: port %0d reads %b in PORT_EN_ACTIVE and %b on csr_port_en, expected %b",
           what,
           p,
           data[p%32],
           csr_port_en[p],
           value
           ));
  endtask

  task automatic expect_flush_done(input int p, input bit value, input string what);
    logic [31:0] data;
    reg_read(A_FLUSH_DONE + 16'(4 * (p / 32)), data);
    checks++;
    if (data[p%32] !== value)
      fail($sformatf("%s: FLUSH_DONE of port %0d reads %b", what, p, data[p%32]));
  endtask

  task automatic expect_enabled_at(input int p, input longint at, input string what);
    while (cycle <= at + 1) @(negedge clk);
    checks++;
    if (enabled_at[p] != at)
      fail(
          $sformatf(
          "%s: port %0d enabled at the apply of cycle %0d, expected %0d", what, p, enabled_at[p], at
          ));
  endtask

  // Reset values and the first cycle after reset
  task automatic test_reset_values();
    logic [31:0] config0;
    logic [31:0] config1;
    logic [31:0] config2;
    config0 = 32'(RADIX % 256) | (32'(NUM_CLASSES) << 8) | (32'(ITERATIONS) << 12) |
        (32'(CELL_BEATS) << 16) | (32'(DATA_W / 8) << 24);
    config1 = 32'(ING_CELLS) | (32'(EGR_CELLS) << 16);
    config2 = 32'(MAX_PKT_BYTES % 65536) | (32'(MAX_PKT_CELLS) << 16);
    expect_read(A_ID, 32'h5842_0100, "ID");
    expect_read(A_CONFIG0, config0, "CONFIG0");
    expect_read(A_CONFIG1, config1, "CONFIG1");
    expect_read(A_CONFIG2, config2, "CONFIG2");
    expect_read(A_CTRL, 0, "CTRL");
    expect_read(A_STATUS, 0, "STATUS");
    expect_read(A_IRQ_RAW, 0, "IRQ_RAW");
    expect_read(A_IRQ_ENABLE, 0, "IRQ_ENABLE");
    expect_read(A_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_read(A_GRP_INDEX, 0, "GRP_INDEX");
    expect_read(A_GRP_CTRL, 0, "GRP_CTRL");
    for (int k = 0; k < 4; k++) begin
      expect_read(A_GRP_DATA + 16'(4 * k), 0, "GRP_DATA");
      expect_read(A_PORT_EN + 16'(4 * k), port_word('1, k), "PORT_EN");
      expect_read(A_PORT_EN_ACTIVE + 16'(4 * k), port_word('1, k), "PORT_EN_ACTIVE");
      expect_read(A_FLUSH_DONE + 16'(4 * k), 0, "FLUSH_DONE");
    end
    for (int c = 0; c < 8; c++) begin
      expect_read(A_WEIGHT + 16'(4 * c), (c < NUM_CLASSES) ? 1 : 0, "WEIGHT");
      expect_read(A_THRESH + 16'(4 * c), (c < NUM_CLASSES) ? ING_CELLS : 0, "THRESH");
    end
    expect_read(A_CORR_LOG, 0, "ECC_CORR_LOG");
    expect_read(A_UNCORR_LOG, 0, "ECC_UNCORR_LOG");
    expect_read(A_DROP_LOG, 0, "DROP_LOG");
    for (int i = 0; i < 40; i++) begin
      int p = $urandom % RADIX;
      int k = $urandom % 16;
      expect_read(A_STATS + 16'(64 * p + 4 * k), 0, "counter after reset");
    end
    checks++;
    if (csr_grp_live !== '0) fail("csr_grp_live not zero after reset");
  endtask

  // Decode errors and read-only registers
  task automatic test_errors();
    logic [15:0] unmapped[$];
    unmapped = '{
        16'h0018,
        16'h001C,
        16'h002C,
        16'h0038,
        16'h003C,
        16'h0050,
        16'h007C,
        16'h00B0,
        16'h00BC,
        16'h010C,
        16'h0110,
        16'h0200,
        16'h0FFC,
        16'h0001,
        16'h0012,
        16'h1002,
        16'hFFFC,
        16'h8000,
        16'(16'h1000 + 64 * RADIX)
    };
    foreach (unmapped[i]) begin
      expect_error(1'b0, unmapped[i], '0);
      expect_error(1'b1, unmapped[i], 32'hFFFF_FFFF);
    end
    expect_error(1'b1, A_ID, 32'h0);
    expect_error(1'b1, A_CONFIG0, 32'h0);
    expect_error(1'b1, A_CONFIG1, 32'h0);
    expect_error(1'b1, A_CONFIG2, 32'h0);
    expect_error(1'b1, A_STATUS, 32'hFFFF_FFFF);
    expect_error(1'b1, A_IRQ_STATUS, 32'hFFFF_FFFF);
    for (int k = 0; k < 4; k++) expect_error(1'b1, A_PORT_EN_ACTIVE + 16'(4 * k), 32'h0);
    expect_error(1'b1, A_STATS, 32'hFFFF_FFFF);
    expect_error(1'b1, A_STATS + 16'(64 * (RADIX - 1) + 60), 32'hFFFF_FFFF);
    expect_read(A_ID, 32'h5842_0100, "ID after write");
    expect_read(A_STATUS, 0, "STATUS after write");
    for (int k = 0; k < 4; k++)
      expect_read(A_PORT_EN_ACTIVE + 16'(4 * k), port_word('1, k), "PORT_EN_ACTIVE after write");
    expect_read(A_STATS, 0, "counter after write");
  endtask

  // Shadow writes with byte strobes, then apply
  task automatic test_shadow_apply();
    logic [31:0] data;
    logic [RADIX-1:0] enables;
    logic [3:0] strb;
    int words = (RADIX + 31) / 32;

    for (int k = 0; k < 4; k++) begin
      data = $urandom;
      strb = 4'($urandom);
      clear_of_apply(3);
      reg_write(A_PORT_EN + 16'(4 * k), data, strb);
      for (int b = 0; b < 32; b++) begin
        int p = 32 * k + b;
        if (p < RADIX && strb[b/8]) m_port_en_shadow[p] = data[b];
      end
    end
    for (int c = 0; c < 8; c++) begin
      data = $urandom;
      strb = 4'($urandom) | 4'b0001;
      if (c == 1) strb = 4'b1110;
      clear_of_apply(3);
      reg_write(A_WEIGHT + 16'(4 * c), data, strb);
      if (c < NUM_CLASSES && strb[0]) m_weight_shadow[c] = data[7:0];
      data = $urandom;
      strb = 4'($urandom);
      clear_of_apply(3);
      reg_write(A_THRESH + 16'(4 * c), data, strb);
      if (c < NUM_CLASSES) begin
        if (strb[0]) m_thresh_shadow[c][7:0] = data[7:0];
        if (strb[1]) m_thresh_shadow[c][9:8] = data[9:8];
      end
    end

    // A threshold above the buffer and one below it
    clear_of_apply(3);
    reg_write(A_THRESH, 32'h3FF);
    m_thresh_shadow[0] = 10'h3FF;
    if (NUM_CLASSES > 1) begin
      clear_of_apply(3);
      reg_write(A_THRESH + 4, 32'(ING_CELLS / 2));
      m_thresh_shadow[1] = 10'(ING_CELLS / 2);
    end

    // Shadows read back, active copies still at reset
    for (int k = 0; k < 4; k++)
      expect_read(A_PORT_EN + 16'(4 * k), port_word(m_port_en_shadow, k), "PORT_EN shadow");
    for (int k = 0; k < 4; k++)
      expect_read(A_PORT_EN_ACTIVE + 16'(4 * k), port_word(m_port_en_active, k),
                  "PORT_EN_ACTIVE before apply");
    for (int c = 0; c < 8; c++) begin
      expect_read(A_WEIGHT + 16'(4 * c), (c < NUM_CLASSES) ? 32'(m_weight_shadow[c]) : 0,
                  "WEIGHT shadow");
      expect_read(A_THRESH + 16'(4 * c), (c < NUM_CLASSES) ? 32'(m_thresh_shadow[c]) : 0,
                  "THRESH shadow");
    end

    // Apply at the next round boundary, outputs checked every cycle
    clear_of_apply(3);
    reg_write(A_CTRL, 32'h1);
    m_apply_pending = 1'b1;
    expect_read(A_CTRL, 0, "CTRL reads zero");
    while (m_apply_pending) @(negedge clk);
    expect_read(A_STATUS, 0, "STATUS after apply");
    for (int k = 0; k < 4; k++)
      expect_read(A_PORT_EN_ACTIVE + 16'(4 * k), port_word(m_port_en_active, k),
                  "PORT_EN_ACTIVE after apply");

    // Pending is visible until the round boundary
    clear_of_apply(3);
    apply_hold = 1'b1;
    reg_write(A_CTRL, 32'h1);
    m_apply_pending = 1'b1;
    expect_read(A_STATUS, 32'h1, "STATUS.APPLY_PENDING");
    apply_hold = 1'b0;
    while (m_apply_pending) @(negedge clk);

    // APPLY ignored without its byte strobe
    clear_of_apply(3);
    reg_write(A_CTRL, 32'h1, 4'b1110);
    expect_read(A_STATUS, 0, "STATUS after unstrobed APPLY");

    // Everything enabled again for the tests that follow. The ports disabled
    // above are held until their flushes end.
    for (int k = 0; k < words; k++) begin
      clear_of_apply(3);
      reg_write(A_PORT_EN + 16'(4 * k), 32'hFFFF_FFFF);
    end
    m_port_en_shadow = '1;
    clear_of_apply(3);
    reg_write(A_CTRL, 32'h1);
    m_apply_pending = 1'b1;
    while (m_apply_pending) @(negedge clk);
    for (int k = 0; k < 4; k++)
      expect_read(A_PORT_EN_ACTIVE + 16'(4 * k), port_word(m_port_en_active, k),
                  "PORT_EN_ACTIVE with enables held");
    finish_flushes();
    wait_boundaries(1);
    enables = csr_port_en;
    checks++;
    if (enables !== {RADIX{1'b1}}) fail("enables not restored");
  endtask

  task automatic wait_grp_idle();
    logic [31:0] data;
    int polls = 0;
    do begin
      reg_read(A_GRP_CTRL, data);
      polls++;
      if (polls > 4 * CELL_BEATS + 20) begin
        fail("GRP_CTRL.BUSY stuck");
        break;
      end
    end while (data[31]);
  endtask

  task automatic grp_write(input int g, input logic [RADIX-1:0] members);
    for (int k = 0; k < (RADIX + 31) / 32; k++)
      reg_write(A_GRP_DATA + 16'(4 * k), port_word(members, k));
    reg_write(A_GRP_INDEX, 32'(g));
    clear_of_apply(3);
    reg_write(A_GRP_CTRL, 32'h1);
    m_grp_write_pending = 1'b1;
    m_grp_write_index = 8'(g);
    m_grp_write_data = members;
  endtask

  task automatic grp_read_check(input int g);
    reg_write(A_GRP_INDEX, 32'(g));
    reg_write(A_GRP_CTRL, 32'h2);
    wait_grp_idle();
    for (int k = 0; k < 4; k++)
      expect_read(A_GRP_DATA + 16'(4 * k), port_word(model_members(g), k), $sformatf(
                  "GRP_DATA of entry %0d", g));
  endtask

  function automatic logic [RADIX-1:0] random_members();
    logic [RADIX-1:0] bits;
    for (int p = 0; p < RADIX; p++) bits[p] = ($urandom % 4 == 0);
    return bits;
  endfunction

  task automatic check_live_all(input string what);
    checks++;
    for (int g = 0; g < 256; g++) begin
      if (csr_grp_live[g] !== model_live(g)) begin
        fail($sformatf(
             "%s: live bit %0d is %b, expected %b", what, g, csr_grp_live[g], model_live(g)));
        break;
      end
    end
  endtask

  // Group table writes, reads, busy errors and the live vector
  task automatic test_group_table();
    logic [31:0] data;
    logic [RADIX-1:0] members;
    int entries[$];
    seq_read_random = 1'b1;

    for (int i = 0; i < 24; i++) begin
      int g = (i < 2) ? 255 * i : $urandom % 256;
      members = random_members();
      if (i == 3) members = '0;
      if (i % 2 == 0) apply_hold = 1'b1;
      grp_write(g, members);
      if (apply_hold) expect_read(A_STATUS, 32'h2, "STATUS.GRP_BUSY during write");

      // Writes while busy fail and change nothing
      if (apply_hold) begin
        expect_error(1'b1, A_GRP_INDEX, 32'(g ^ 1));
        expect_error(1'b1, A_GRP_DATA, ~port_word(members, 0));
        expect_error(1'b1, A_GRP_CTRL, 32'h2);
        expect_read(A_GRP_INDEX, 32'(g), "GRP_INDEX after refused write");
        expect_read(A_GRP_DATA, port_word(members, 0), "GRP_DATA after refused write");
      end
      apply_hold = 1'b0;

      wait_grp_idle();
      checks++;
      if (m_grp_write_pending) fail("group write finished before the round boundary");
      checks++;
      if (csr_grp_live[g] !== model_live(g)) fail($sformatf("live bit %0d after write", g));
      entries.push_back(g);
    end
    check_live_all("after table writes");

    foreach (entries[i]) if (i % 3 == 0) grp_read_check(entries[i]);
    for (int i = 0; i < 8; i++) grp_read_check($urandom % 256);
    seq_read_random = 1'b0;
  endtask

  // Live vector after an apply that changes the enables, with the sequencer
  // reading in every phase it may. Entries spread over the table hold only the
  // last port, so disabling it must clear each of them.
  task automatic test_live_walk();
    int lag;
    int bound = (256 / 2 + 2) * CELL_BEATS;
    logic [RADIX-1:0] last_port;
    last_port = '0;
    last_port[RADIX-1] = 1'b1;
    for (int g = 7; g < 256; g += 31) begin
      grp_write(g, last_port);
      wait_grp_idle();
    end
    grp_write(255, last_port);
    wait_grp_idle();

    seq_read_busy = 1'b1;
    for (int round = 0; round < 2; round++) begin
      m_port_en_shadow = '1;
      if (round == 0) m_port_en_shadow[RADIX-1] = 1'b0;
      checks++;
      if (csr_grp_live[255] !== (round == 1 ? 1'b0 : 1'b1)) fail("live bit 255 before the apply");
      for (int k = 0; k < (RADIX + 31) / 32; k++) begin
        clear_of_apply(3);
        reg_write(A_PORT_EN + 16'(4 * k), port_word(m_port_en_shadow, k));
      end
      clear_of_apply(3);
      reg_write(A_CTRL, 32'h1);
      m_apply_pending = 1'b1;
      while (m_apply_pending) @(negedge clk);
      lag = 0;
      while (lag <= bound) begin
        bit same = 1'b1;
        for (int g = 0; g < 256; g++) if (csr_grp_live[g] !== model_live(g)) same = 1'b0;
        if (same) break;
        @(negedge clk);
        lag++;
      end
      $display("live vector settled %0d cycles after the apply (bound %0d)", lag, bound);
      checks++;
      if (lag > bound) fail("live vector later than its bound");
      check_live_all("after the live walk");
      finish_flushes();
    end
    seq_read_busy = 1'b0;
  endtask

  // Random events, then every counter, log and interrupt bit
  task automatic random_events(input int cycles);
    for (int t = 0; t < cycles; t++) begin
      @(negedge clk);
      for (int p = 0; p < RADIX; p++) begin
        ing_rx_pkt[p] = ($urandom % 5 == 0);
        ing_drop[p] = ($urandom % 23 == 0);
        ing_drop_rsn[p*4+:4] = 4'(2 + $urandom % 8);
        egr_tx_pkt[p] = ($urandom % 5 == 0);
        egr_err_drop[p] = ($urandom % 97 == 0);
        egr_discard[p] = ($urandom % 41 == 0);
        voq_flush_valid[p] = ($urandom % 13 == 0);
        voq_flush_cells[p*ING_CNT_W+:ING_CNT_W] = ING_CNT_W'($urandom % (ING_CELLS + 1));
        voq_mc_retire[p] = ($urandom % 17 == 0);
        voq_ecc_corr_cnt[p*3+:3] = ($urandom % 53 == 0) ? 3'(1 + $urandom % 7) : 3'd0;
        voq_ecc_corr_mem[p*3+:3] = 3'($urandom % 5);
        voq_ecc_corr_addr[p*11+:11] = 11'($urandom);
        voq_ecc_uncorr_cnt[p*3+:3] = ($urandom % 89 == 0) ? 3'(1 + $urandom % 7) : 3'd0;
        voq_ecc_uncorr_mem[p*3+:3] = 3'($urandom % 5);
        voq_ecc_uncorr_addr[p*11+:11] = 11'($urandom);
        voq_reinit_req[p] = ($urandom % 211 == 0);
        seq_reinit[p] = ($urandom % 101 == 0);
        seq_flush_done[p] = ($urandom % 131 == 0);
      end
    end
    @(negedge clk);
    quiet_events();
    wait_cycles(3);
  endtask

  task automatic check_counters();
    for (int p = 0; p < RADIX; p++)
      for (int k = 0; k < 16; k++)
        expect_read(A_STATS + 16'(64 * p + 4 * k), m_count[p][k], $sformatf(
                    "port %0d counter %0d", p, k));
  endtask

  task automatic check_status_regs();
    expect_read(A_IRQ_RAW, 32'(m_irq_raw), "IRQ_RAW");
    expect_read(A_CORR_LOG, m_corr_log, "ECC_CORR_LOG");
    expect_read(A_UNCORR_LOG, m_uncorr_log, "ECC_UNCORR_LOG");
    expect_read(A_DROP_LOG, m_drop_log, "DROP_LOG");
    for (int k = 0; k < 4; k++)
      expect_read(A_FLUSH_DONE + 16'(4 * k), port_word(m_flush_done, k), "FLUSH_DONE");
  endtask

  task automatic test_counters();
    random_events(300);
    check_counters();
    check_status_regs();
  endtask

  // A counter read while its event counts returns the old value
  task automatic test_read_during_event();
    int p = RADIX - 1;
    logic [31:0] prior;
    logic [31:0] data;
    bit err;
    prior = m_count[p][0];
    fork
      apb(1'b0, A_STATS + 16'(64 * p), '0, 4'h0, data, err);
      begin
        @(negedge clk);
        @(negedge clk);
        ing_rx_pkt[p] = 1'b1;
        @(negedge clk);
        ing_rx_pkt[p] = 1'b0;
      end
    join
    check32("counter read in its event cycle", data, prior);
    wait_cycles(3);
    expect_read(A_STATS + 16'(64 * p), prior + 1, "counter after the event");
  endtask

  // Lowest port logged, W1C clears, and events beat a clear in the same cycle
  task automatic test_logs_irq();
    logic [31:0] data;
    int low = (RADIX > 4) ? 3 : 1;

    @(negedge clk);
    voq_ecc_corr_cnt[(RADIX-1)*3+:3] = 3'd1;
    voq_ecc_corr_cnt[low*3+:3] = 3'd1;
    voq_ecc_corr_mem[low*3+:3] = 3'd2;
    voq_ecc_corr_addr[low*11+:11] = 11'h6A5;
    voq_ecc_uncorr_cnt[(RADIX-1)*3+:3] = 3'd1;
    voq_ecc_uncorr_mem[(RADIX-1)*3+:3] = 3'd4;
    voq_ecc_uncorr_addr[(RADIX-1)*11+:11] = 11'h555;
    ing_drop[RADIX-1] = 1'b1;
    ing_drop[low+1] = 1'b1;
    ing_drop_rsn[(low+1)*4+:4] = 4'd7;
    @(negedge clk);
    quiet_events();
    wait_cycles(3);
    expect_read(A_CORR_LOG, 32'h8000_0000 | (32'd2 << 24) | (32'(low) << 16) | 32'h6A5,
                "ECC_CORR_LOG lowest port");
    expect_read(A_UNCORR_LOG, 32'h8000_0000 | (32'd4 << 24) | (32'(RADIX - 1) << 16) | 32'h555,
                "ECC_UNCORR_LOG");
    expect_read(A_DROP_LOG, 32'h8000_0000 | (32'(low + 1) << 16) | 32'd7, "DROP_LOG lowest port");

    // VALID clears with strobe 3 only, other bits stay
    reg_write(A_DROP_LOG, 32'h8000_0000, 4'b0111);
    expect_read(A_DROP_LOG, m_drop_log, "DROP_LOG after unstrobed clear");
    reg_write(A_DROP_LOG, 32'hFFFF_FFFF);
    m_drop_log[31] = 1'b0;
    expect_read(A_DROP_LOG, m_drop_log, "DROP_LOG after clear");

    // Interrupt enable, status and W1C
    reg_write(A_IRQ_RAW, 32'h3F);
    m_irq_raw = '0;
    expect_read(A_IRQ_RAW, 0, "IRQ_RAW after clear");
    reg_write(A_IRQ_ENABLE, 32'h0000_002A);
    m_irq_enable = 6'h2A;
    expect_read(A_IRQ_ENABLE, 32'h2A, "IRQ_ENABLE");
    reg_write(A_IRQ_ENABLE, 32'hFFFF_FF15, 4'b0000);
    expect_read(A_IRQ_ENABLE, 32'h2A, "IRQ_ENABLE after unstrobed write");
    checks++;
    if (irq !== 1'b0) fail("irq without a raw bit");

    @(negedge clk);
    voq_reinit_req[0] = 1'b1;
    @(negedge clk);
    quiet_events();
    wait_cycles(5);
    seq_reinit[0] = 1'b1;
    @(negedge clk);
    quiet_events();
    wait_cycles(3);
    m_irq_raw[2] = 1'b1;
    expect_read(A_IRQ_RAW, 32'h04, "IRQ_RAW.REINIT");
    expect_read(A_IRQ_STATUS, 32'h00, "IRQ_STATUS with REINIT masked");
    checks++;
    if (irq !== 1'b0) fail("irq with a masked bit");

    @(negedge clk);
    egr_err_drop[0] = 1'b1;
    voq_ecc_uncorr_cnt[2:0] = 3'd1;
    voq_ecc_uncorr_mem[2:0] = 3'd0;
    @(negedge clk);
    quiet_events();
    wait_cycles(3);
    expect_read(A_IRQ_RAW, 32'h26, "IRQ_RAW.EGR_ERR and ECC_UNCORR");
    expect_read(A_IRQ_STATUS, 32'h22, "IRQ_STATUS");
    checks++;
    if (irq !== 1'b1) fail("irq low with a status bit");

    reg_write(A_IRQ_RAW, 32'h22);
    m_irq_raw = 6'h04;
    expect_read(A_IRQ_RAW, 32'h04, "IRQ_RAW after partial clear");
    checks++;
    if (irq !== 1'b0) fail("irq after clear");

    // An event in the first access cycle of a clearing write wins
    for (int lead = 0; lead < 3; lead++) begin
      fork
        reg_write(A_IRQ_RAW, 32'h08);
        begin
          @(negedge clk);
          repeat (lead) @(negedge clk);
          ing_drop[0] = 1'b1;
          ing_drop_rsn[3:0] = 4'd9;
          @(negedge clk);
          quiet_events();
        end
      join
      wait_cycles(3);
      expect_read(A_IRQ_RAW, 32'h0C, $sformatf("IRQ_RAW.DROP after clear and event, %0d", lead));
      expect_read(A_DROP_LOG, 32'h8000_0009, "DROP_LOG after clear and event");
      reg_write(A_IRQ_RAW, 32'h08);
      reg_write(A_DROP_LOG, 32'h8000_0000);
      m_irq_raw = 6'h04;
      m_drop_log[31] = 1'b0;
    end

    // Flush done bits
    @(negedge clk);
    seq_flush_done[0] = 1'b1;
    seq_flush_done[RADIX-1] = 1'b1;
    @(negedge clk);
    quiet_events();
    wait_cycles(3);
    for (int k = 0; k < 4; k++)
      expect_read(A_FLUSH_DONE + 16'(4 * k), port_word(m_flush_done, k), "FLUSH_DONE set");
    reg_write(A_FLUSH_DONE, 32'h1);
    m_flush_done[0] = 1'b0;
    reg_write(A_FLUSH_DONE + 16'(4 * ((RADIX - 1) / 32)), 32'hFFFF_FFFF, 4'b0111);
    for (int p = 0; p < RADIX; p++)
      if (p / 32 == (RADIX - 1) / 32 && p % 32 < 24) m_flush_done[p] = 1'b0;
    check_status_regs();
  endtask

  // Decode model of the register map
  function automatic bit map_hit(input logic [15:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr inside {A_ID, A_CONFIG0, A_CONFIG1, A_CONFIG2, A_CTRL, A_STATUS, A_IRQ_RAW,
                     A_IRQ_ENABLE, A_IRQ_STATUS, A_GRP_INDEX, A_GRP_CTRL})
      return 1'b1;
    if (addr inside {A_CORR_LOG, A_UNCORR_LOG, A_DROP_LOG}) return 1'b1;
    if (addr >= A_GRP_DATA && addr < A_GRP_DATA + 16) return 1'b1;
    if (addr >= A_PORT_EN && addr < A_PORT_EN + 16) return 1'b1;
    if (addr >= A_PORT_EN_ACTIVE && addr < A_PORT_EN_ACTIVE + 16) return 1'b1;
    if (addr >= A_FLUSH_DONE && addr < A_FLUSH_DONE + 16) return 1'b1;
    if (addr >= A_WEIGHT && addr < A_WEIGHT + 32) return 1'b1;
    if (addr >= A_THRESH && addr < A_THRESH + 32) return 1'b1;
    return (addr >= A_STATS) && (32'(addr) < 32'(A_STATS) + 64 * RADIX);
  endfunction

  function automatic bit map_read_only(input logic [15:0] addr);
    if (addr inside {A_ID, A_CONFIG0, A_CONFIG1, A_CONFIG2, A_STATUS, A_IRQ_STATUS}) return 1'b1;
    if (addr >= A_PORT_EN_ACTIVE && addr < A_PORT_EN_ACTIVE + 16) return 1'b1;
    return addr >= A_STATS;
  endfunction

  // Every word below the counters, the counters of absent ports (every third
  // word above RADIX 32), a sample above them, and every register at each
  // misaligned offset
  task automatic test_decode_sweep();
    logic [15:0] addr;
    logic [15:0] mapped[$];
    int errored = 0;
    logic [31:0] grp_index;

    reg_read(A_GRP_INDEX, grp_index);

    for (int a = 0; a < 32'h1000; a += 4) begin
      addr = 16'(a);
      if (map_hit(addr)) mapped.push_back(addr);
      else begin
        expect_error(1'b0, addr, '0);
        expect_error(1'b1, addr, 32'hFFFF_FFFF);
        errored++;
      end
    end
    for (int a = 32'h1000 + 64 * RADIX; a < 32'h3000; a += 4) begin
      if (RADIX > 32 && (a / 4) % 3 != 0) continue;
      expect_error(1'b0, 16'(a), '0);
      expect_error(1'b1, 16'(a), 32'hFFFF_FFFF);
      errored++;
    end
    for (int i = 0; i < 64; i++) begin
      addr = 16'(32'h3000 + ($urandom % 32'hD000));
      if (map_hit(addr)) continue;
      expect_error(1'b0, addr, '0);
      expect_error(1'b1, addr, 32'hFFFF_FFFF);
      errored++;
    end
    mapped.push_back(A_STATS);
    mapped.push_back(16'(A_STATS + 64 * (RADIX - 1) + 60));
    foreach (mapped[i]) begin
      for (int offset = 1; offset < 4; offset++) begin
        expect_error(1'b0, mapped[i] + 16'(offset), '0);
        expect_error(1'b1, mapped[i] + 16'(offset), 32'hFFFF_FFFF);
        errored++;
      end
    end
    $display("decode sweep: %0d unmapped or misaligned addresses", errored);

    // Refused writes change nothing
    expect_read(A_PORT_EN, port_word(m_port_en_shadow, 0), "PORT_EN after misaligned writes");
    expect_read(A_IRQ_ENABLE, 32'(m_irq_enable), "IRQ_ENABLE after misaligned writes");
    expect_read(A_WEIGHT, 32'(m_weight_shadow[0]), "WEIGHT0 after misaligned writes");
    expect_read(A_GRP_INDEX, grp_index, "GRP_INDEX after misaligned writes");
  endtask

  // Every read-only word refuses a write
  task automatic test_read_only_writes();
    logic [15:0] targets[$];
    targets = '{A_ID, A_CONFIG0, A_CONFIG1, A_CONFIG2, A_STATUS, A_IRQ_STATUS};
    for (int k = 0; k < 4; k++) targets.push_back(A_PORT_EN_ACTIVE + 16'(4 * k));
    for (int k = 0; k < 16; k++) begin
      targets.push_back(A_STATS + 16'(4 * k));
      targets.push_back(A_STATS + 16'(64 * (RADIX - 1) + 4 * k));
      targets.push_back(A_STATS + 16'(64 * ($urandom % RADIX) + 4 * k));
    end
    foreach (targets[i]) begin
      checks++;
      if (!map_read_only(targets[i]))
        fail($sformatf("%04h is not read-only in the model", targets[i]));
      expect_error(1'b1, targets[i], 32'hFFFF_FFFF);
    end
    check_after_refused_writes();
  endtask

  task automatic check_after_refused_writes();
    expect_read(A_ID, 32'h5842_0100, "ID after refused writes");
    expect_read(A_STATUS, 32'(m_apply_pending), "STATUS after refused writes");
    for (int k = 0; k < 4; k++)
      expect_read(A_PORT_EN_ACTIVE + 16'(4 * k), port_word(m_port_en_active, k),
                  "PORT_EN_ACTIVE after refused writes");
    for (int k = 0; k < 16; k++)
      expect_read(A_STATS + 16'(4 * k), m_count[0][k], "counter after refused writes");
  endtask

  // Counters are loaded near their end by a hierarchical deposit, because
  // counting to 2^32 with events would take hours of simulation.
  logic [31:0] preset[RADIX][16];
  event preset_load;

  for (genvar p = 0; p < RADIX; p++) begin : g_preset_port
    for (genvar k = 0; k < 16; k++) begin : g_preset_count
      always @(preset_load) dut.u_stats.g_port[p].g_cnt[k].cnt_q = preset[p][k];
    end
  end

  // Every counter of every port through its wrap. A burst drives every event
  // of every port for 16 cycles: two events of each drop reason, 16 of every
  // other single event, and counts for FLUSH_CELLS and the ECC counters.
  task automatic test_wrap();
    localparam int BURST = 16;
    for (int p = 0; p < RADIX; p++) begin
      for (int k = 0; k < 16; k++) begin
        int room;
        if (k >= 2 && k <= 9) room = 1 + $urandom % 2;
        else if (k == 10) room = 1 + $urandom % (BURST * ING_CELLS / 2);
        else if (k == 12 || k == 13) room = 1 + $urandom % 40;
        else room = 1 + $urandom % BURST;
        preset[p][k] = 32'hFFFF_FFFF - 32'(room - 1);
      end
    end
    wait_cycles(3);
    ->preset_load;
    for (int p = 0; p < RADIX; p++) for (int k = 0; k < 16; k++) m_count[p][k] = preset[p][k];
    for (int p = 0; p < RADIX; p += (RADIX > 8) ? RADIX / 8 : 1)
      for (int k = 0; k < 16; k += 5)
        expect_read(A_STATS + 16'(64 * p + 4 * k), preset[p][k], "counter after deposit");

    for (int t = 0; t < BURST; t++) begin
      @(negedge clk);
      ing_rx_pkt = '1;
      egr_tx_pkt = '1;
      ing_drop = '1;
      egr_err_drop = '1;
      voq_mc_retire = '1;
      egr_discard = '1;
      voq_flush_valid = '1;
      for (int p = 0; p < RADIX; p++) begin
        ing_drop_rsn[p*4+:4] = 4'(2 + (t + p) % 8);
        voq_flush_cells[p*ING_CNT_W+:ING_CNT_W] = ING_CNT_W'(ING_CELLS - t % 3);
        voq_ecc_corr_cnt[p*3+:3] = 3'(7 - t % 2);
        voq_ecc_corr_mem[p*3+:3] = 3'(t % 5);
        voq_ecc_uncorr_cnt[p*3+:3] = 3'(1 + (t + p) % 7);
        voq_ecc_uncorr_mem[p*3+:3] = 3'(1 + t % 4);
      end
    end
    @(negedge clk);
    quiet_events();
    wait_cycles(3);

    for (int p = 0; p < RADIX; p++) begin
      for (int k = 0; k < 16; k++) begin
        checks++;
        if (m_count[p][k] >= preset[p][k])
          fail($sformatf("port %0d counter %0d did not reach its wrap in the model", p, k));
      end
    end
    check_counters();
    check_status_regs();
  endtask

  // Waits for the negedge two cycles before an apply, so that an access
  // started now has its first access cycle in the apply cycle
  task automatic align_to_apply();
    do @(negedge clk); while (phase != (SNAP + CELL_BEATS - 2) % CELL_BEATS);
  endtask

  bit first_access_apply;
  longint first_access_at;
  bit in_access = 1'b0;
  always @(posedge clk) begin
    if (psel && penable) begin
      if (!in_access) begin
        first_access_apply <= seq_cfg_apply;
        first_access_at <= cycle;
      end
      in_access <= !pready;
    end else in_access <= 1'b0;
  end

  task automatic check_landed(input string what);
    checks++;
    if (!first_access_apply) fail($sformatf("%s did not land in the apply cycle", what));
  endtask

  // Writes whose first access cycle is the apply cycle
  task automatic test_apply_cycle();
    logic [RADIX-1:0] old_enables;
    logic [RADIX-1:0] new_enables;
    logic [31:0] data;
    logic [RADIX-1:0] members;
    int g;

    // A shadow write in the apply cycle misses that apply
    old_enables = m_port_en_active;
    new_enables = old_enables;
    new_enables[0] = 1'b0;
    new_enables[RADIX-1] = 1'b0;
    clear_of_apply(3);
    reg_write(A_CTRL, 32'h1);
    m_apply_pending = 1'b1;
    align_to_apply();
    reg_write(A_PORT_EN, port_word(new_enables, 0));
    check_landed("PORT_EN write");
    if (RADIX > 32) begin
      clear_of_apply(3);
      reg_write(A_PORT_EN + 16'(4 * ((RADIX - 1) / 32)), port_word(new_enables, (RADIX - 1) / 32));
    end
    m_port_en_shadow = new_enables;
    align_to_apply();
    reg_write(A_WEIGHT, 32'h0000_0007);
    check_landed("WEIGHT write");
    m_weight_shadow[0] = 8'd7;
    expect_read(A_STATUS, 0, "STATUS after the apply");
    expect_read(A_PORT_EN_ACTIVE, port_word(old_enables, 0), "PORT_EN_ACTIVE keeps the old value");
    expect_read(A_PORT_EN, port_word(new_enables, 0), "PORT_EN keeps the new value");
    checks++;
    if (csr_port_en !== old_enables) fail("a shadow write in the apply cycle was taken");
    clear_of_apply(3);
    reg_write(A_CTRL, 32'h1);
    m_apply_pending = 1'b1;
    while (m_apply_pending) @(negedge clk);
    @(negedge clk);
    checks++;
    if (csr_port_en !== new_enables || csr_weight[7:0] !== 8'd7)
      fail("the next apply missed the write");
    finish_flushes();

    // An APPLY in the apply cycle is taken at the next boundary
    clear_of_apply(3);
    reg_write(A_PORT_EN, port_word(old_enables, 0));
    if (RADIX > 32) begin
      clear_of_apply(3);
      reg_write(A_PORT_EN + 16'(4 * ((RADIX - 1) / 32)), port_word(old_enables, (RADIX - 1) / 32));
    end
    m_port_en_shadow = old_enables;
    align_to_apply();
    reg_write(A_CTRL, 32'h1);
    check_landed("APPLY");
    m_apply_pending = 1'b1;
    checks++;
    if (csr_port_en !== new_enables) fail("APPLY in the apply cycle was taken at once");
    while (m_apply_pending) @(negedge clk);
    @(negedge clk);
    checks++;
    if (csr_port_en !== old_enables)
      fail("APPLY in the apply cycle was not taken at the next boundary");

    // An APPLY in the apply cycle while one is pending: both boundaries apply
    clear_of_apply(3);
    reg_write(A_WEIGHT, 32'h0000_0001);
    m_weight_shadow[0] = 8'd1;
    clear_of_apply(3);
    reg_write(A_CTRL, 32'h1);
    m_apply_pending = 1'b1;
    align_to_apply();
    reg_write(A_CTRL, 32'h1);
    check_landed("second APPLY");
    m_apply_pending = 1'b1;
    expect_read(A_STATUS, 32'h1, "APPLY_PENDING kept by an APPLY in the apply cycle");
    while (m_apply_pending) @(negedge clk);
    expect_read(A_STATUS, 0, "STATUS after the second boundary");

    // A table write command in the apply cycle is written at the next
    // boundary. The entry starts with no enabled member, and the sequencer
    // reads it in every phase it may.
    do g = $urandom % 256; while (model_live(g));
    seq_read_index = g;
    seq_read_busy = 1'b1;
    members = random_members();
    members[0] = 1'b1;
    for (int k = 0; k < (RADIX + 31) / 32; k++)
      reg_write(A_GRP_DATA + 16'(4 * k), port_word(members, k));
    reg_write(A_GRP_INDEX, 32'(g));
    align_to_apply();
    reg_write(A_GRP_CTRL, 32'h1);
    check_landed("GRP_CTRL.WRITE");
    m_grp_write_pending = 1'b1;
    m_grp_write_index = 8'(g);
    m_grp_write_data = members;
    checks++;
    if (csr_grp_live[g] !== 1'b0)
      fail("live bit set by a table write at the boundary of its command");
    reg_read(A_GRP_CTRL, data);
    checks++;
    if (!data[31] || !data[0])
      fail($sformatf("GRP_CTRL reads %08h after a write in the apply cycle", data));
    wait_grp_idle();
    seq_read_busy  = 1'b0;
    seq_read_index = -1;
    checks++;
    if (csr_grp_live[g] !== model_live(g)) fail("live bit of the entry written at the boundary");
    grp_read_check(g);
  endtask

  // Waits for the live vector to match the enables, within the bound of a
  // rebuild with the sequencer reading in every phase it may
  task automatic wait_live(input string what);
    int bound = (256 / 2 + 2) * CELL_BEATS;
    int lag = 0;
    while (lag <= bound) begin
      bit same = 1'b1;
      for (int g = 0; g < 256; g++) if (csr_grp_live[g] !== model_live(g)) same = 1'b0;
      if (same) break;
      @(negedge clk);
      lag++;
    end
    checks++;
    if (lag > bound) fail($sformatf("%s: live vector later than %0d cycles", what, bound));
    check_live_all(what);
  endtask

  task automatic restore_enables();
    longint at;
    finish_flushes();
    apply_enables('1, at);
    checks++;
    if (csr_port_en !== {RADIX{1'b1}}) fail("enables not restored");
    wait_live("after the enables were restored");
  endtask

  function automatic int other_port(input int p);
    return (p + 1 + $urandom % (RADIX - 1)) % RADIX;
  endfunction

  // An enable applied at the boundary right after the disable's is held
  // until the flush is over. The rest of that apply takes effect at once.
  task automatic test_hold_next_apply();
    int p = $urandom % RADIX;
    int q = other_port(p);
    logic [RADIX-1:0] enables;
    logic [7:0] weight;
    longint disabled_at;
    longint over;
    longint release_at;
    int strobes_before;
    enables = '1;
    weight = 8'(2 + $urandom % 200);

    enables[p] = 1'b0;
    apply_enables(enables, disabled_at);
    strobes_before = strobes;

    apply_hold = 1'b1;
    enables[p] = 1'b1;
    enables[q] = 1'b0;
    write_enables(enables);
    reg_write(A_WEIGHT, 32'(weight));
    m_weight_shadow[0] = weight;
    request_apply();
    apply_hold = 1'b0;
    while (m_apply_pending) @(negedge clk);
    checks++;
    if (strobes != strobes_before + 1) fail("the enable missed the boundary after the disable");
    checks++;
    if (csr_port_en[q] !== 1'b0 || csr_weight[7:0] !== weight)
      fail("the rest of the holding apply was not taken");
    expect_port_active(p, 1'b0, "enable at the next boundary");
    expect_read(A_PORT_EN + 16'(4 * (p / 32)), port_word(m_port_en_shadow, p / 32),
                "PORT_EN with the enable held");
    expect_read(A_STATUS, 0, "STATUS with the enable held");
    wait_boundaries(4);
    expect_port_active(p, 1'b0, "enable held four boundaries on");

    wait_cycles($urandom % CELL_BEATS);
    flush_done_strobe(RADIX'(1) << p, over);
    release_at = boundary_at_or_after(over);
    expect_enabled_at(p, release_at, "release after the flush");
    expect_port_active(p, 1'b1, "after the release");
    expect_flush_done(p, 1'b1, "after the release");
    wait_live("after the release");
    restore_enables();
  endtask

  // An enable applied some boundaries into the flush, and an apply of other
  // fields while it is held
  task automatic test_hold_late();
    int p = $urandom % RADIX;
    logic [RADIX-1:0] enables;
    logic [7:0] weight;
    longint at;
    longint over;
    longint release_at;
    enables = '1;
    weight = 8'(2 + $urandom % 200);

    enables[p] = 1'b0;
    apply_enables(enables, at);
    wait_boundaries(1 + $urandom % 4);
    enables[p] = 1'b1;
    apply_enables(enables, at);
    expect_port_active(p, 1'b0, "enable applied during the flush");

    clear_of_apply(3);
    reg_write(A_WEIGHT, 32'(weight));
    m_weight_shadow[0] = weight;
    request_apply();
    while (m_apply_pending) @(negedge clk);
    checks++;
    if (csr_weight[7:0] !== weight) fail("weight not applied while an enable is held");
    expect_port_active(p, 1'b0, "enable held over an apply of other fields");

    wait_cycles(20 + $urandom % 100);
    flush_done_strobe(RADIX'(1) << p, over);
    release_at = boundary_at_or_after(over);
    expect_enabled_at(p, release_at, "late release");
    wait_live("after the late release");
    restore_enables();
  endtask

  // Port p is disabled, and its flush ends so that FLUSH_DONE first reads 1
  // at boundary B (lead 2) or in the cycle after it (lead 1). The enable is
  // applied at B or held from an earlier apply.
  task automatic boundary_case(input int p, input bit enable_at_boundary, input int lead);
    logic [RADIX-1:0] enables;
    logic [31:0] data;
    longint at;
    longint over;
    longint boundary;
    longint expected;
    string what;
    what = $sformatf(
        "enable %s, done %0d cycles before the boundary",
        enable_at_boundary ? "applied at the boundary" : "held",
        lead
    );
    enables = '1;
    clear_flush_done(p);
    enables[p] = 1'b0;
    apply_enables(enables, at);
    enables[p] = 1'b1;
    if (enable_at_boundary) begin
      apply_hold = 1'b1;
      write_enables(enables);
      request_apply();
    end else begin
      apply_enables(enables, at);
      expect_port_active(p, 1'b0, what);
    end

    align_to_apply();
    apply_hold = 1'b0;
    boundary   = cycle + 2;
    fork
      reg_read(A_FLUSH_DONE + 16'(4 * (p / 32)), data);
      begin
        repeat (2 - lead) @(negedge clk);
        flush_done_strobe(RADIX'(1) << p, over);
      end
    join
    check_landed($sformatf("FLUSH_DONE read, %s", what));
    checks++;
    if (data[p%32] !== (lead == 2))
      fail($sformatf("%s: FLUSH_DONE reads %b at the boundary", what, data[p%32]));
    expected = (lead == 2) ? boundary : boundary + CELL_BEATS;
    checks++;
    if (boundary_at_or_after(over) != expected) fail($sformatf("%s: boundary misplaced", what));
    expect_enabled_at(p, expected, what);
    expect_port_active(p, 1'b1, what);
  endtask

  task automatic test_hold_boundary();
    int p = $urandom % RADIX;
    boundary_case(p, 1'b1, 2);
    boundary_case(p, 1'b1, 1);
    boundary_case(p, 1'b0, 2);
    boundary_case(p, 1'b0, 1);
    wait_live("after the boundary cases");
    restore_enables();
  endtask

  // A disable while the enable is held cancels it, also at the boundary that
  // would have released it
  task automatic test_hold_cancel();
    int p = $urandom % RADIX;
    int disables_before = disables_seen[p];
    logic [RADIX-1:0] enables;
    longint at;
    longint over;
    longint boundary;
    enables = '1;
    clear_flush_done(p);

    enables[p] = 1'b0;
    apply_enables(enables, at);
    enables[p] = 1'b1;
    apply_enables(enables, at);
    expect_port_active(p, 1'b0, "enable held");
    enables[p] = 1'b0;
    apply_enables(enables, at);
    wait_boundaries(2);
    flush_done_strobe(RADIX'(1) << p, over);
    wait_boundaries(3);
    expect_port_active(p, 1'b0, "cancelled enable after the flush");
    expect_flush_done(p, 1'b1, "after the cancelled enable");
    clear_flush_done(p);
    wait_boundaries(3);
    expect_flush_done(p, 1'b0, "a while after the clear");
    checks++;
    if (disables_seen[p] != disables_before + 1)
      fail("the cancelled enable disabled the port again");
    enables[p] = 1'b1;
    apply_enables(enables, at);
    expect_enabled_at(p, at, "enable after the cancelled one");

    // The disabling apply falls at the release boundary
    enables[p] = 1'b0;
    apply_enables(enables, at);
    enables[p] = 1'b1;
    apply_enables(enables, at);
    apply_hold = 1'b1;
    enables[p] = 1'b0;
    write_enables(enables);
    request_apply();
    align_to_apply();
    apply_hold = 1'b0;
    boundary   = cycle + 2;
    flush_done_strobe(RADIX'(1) << p, over);
    while (cycle <= boundary + 1) @(negedge clk);
    checks++;
    if (m_apply_cycle != boundary || over != boundary)
      fail("the disable did not meet the release boundary");
    wait_boundaries(3);
    expect_port_active(p, 1'b0, "disable at the release boundary");
    checks++;
    if (disables_seen[p] != disables_before + 2) fail("port disabled again after the boundary");
    enables[p] = 1'b1;
    apply_enables(enables, at);
    expect_enabled_at(p, at, "enable after the disable at the boundary");
    restore_enables();
  endtask

  // The done event ends the flush, whatever FLUSH_DONE reads
  task automatic test_hold_done_clear();
    int p = $urandom % RADIX;
    logic [RADIX-1:0] enables;
    longint at;
    longint over;
    longint boundary;
    enables = '1;

    // A bit left at 1 by an earlier flush
    enables[p] = 1'b0;
    apply_enables(enables, at);
    flush_done_strobe(RADIX'(1) << p, over);
    wait_cycles(2);
    enables[p] = 1'b1;
    apply_enables(enables, at);
    expect_enabled_at(p, at, "enable after a finished flush");
    enables[p] = 1'b0;
    apply_enables(enables, at);
    enables[p] = 1'b1;
    apply_enables(enables, at);
    expect_flush_done(p, 1'b1, "left from the earlier flush");
    wait_boundaries(3);
    expect_port_active(p, 1'b0, "enable held with FLUSH_DONE at 1");

    // Cleared while the enable is held
    clear_flush_done(p);
    expect_flush_done(p, 1'b0, "cleared while held");
    wait_boundaries(2);
    expect_port_active(p, 1'b0, "enable held after the clear");

    // Clear in the cycle the block sets the bit. The event wins.
    do @(negedge clk); while (phase != (SNAP + CELL_BEATS - 3) % CELL_BEATS);
    boundary = cycle + 3;
    fork
      reg_write(A_FLUSH_DONE + 16'(4 * (p / 32)), 32'h1 << (p % 32));
      begin
        @(negedge clk);
        flush_done_strobe(RADIX'(1) << p, over);
      end
    join
    checks++;
    if (first_access_at != boundary - 1) fail("the clear did not meet the setting of FLUSH_DONE");
    expect_enabled_at(p, boundary, "clear in the cycle FLUSH_DONE is set");
    expect_flush_done(p, 1'b1, "after a clear in its setting cycle");

    // Clear in the first cycle the bit reads 1
    clear_flush_done(p);
    enables[p] = 1'b0;
    apply_enables(enables, at);
    enables[p] = 1'b1;
    apply_enables(enables, at);
    align_to_apply();
    boundary = cycle + 2;
    fork
      reg_write(A_FLUSH_DONE + 16'(4 * (p / 32)), 32'h1 << (p % 32));
      flush_done_strobe(RADIX'(1) << p, over);
    join
    m_flush_done[p] = 1'b0;
    checks++;
    if (first_access_at != boundary) fail("the clear did not land in the boundary cycle");
    expect_enabled_at(p, boundary, "clear in the first cycle FLUSH_DONE reads 1");
    expect_flush_done(p, 1'b0, "after a clear in its first cycle");
    restore_enables();
  endtask

  // Two ports held at once, released one after the other and then together
  task automatic test_hold_two_ports();
    int p = $urandom % RADIX;
    int q = other_port(p);
    logic [RADIX-1:0] enables;
    longint at;
    longint over;
    longint release_at;
    enables = '1;

    enables[p] = 1'b0;
    apply_enables(enables, at);
    enables[p] = 1'b1;
    enables[q] = 1'b0;
    apply_enables(enables, at);
    enables[q] = 1'b1;
    apply_enables(enables, at);
    expect_port_active(p, 1'b0, "first port held");
    expect_port_active(q, 1'b0, "second port held");

    wait_cycles($urandom % (2 * CELL_BEATS));
    flush_done_strobe(RADIX'(1) << q, over);
    release_at = boundary_at_or_after(over);
    expect_enabled_at(q, release_at, "second port released first");
    expect_port_active(p, 1'b0, "first port still held");
    wait_boundaries(1 + $urandom % 3);
    wait_cycles($urandom % CELL_BEATS);
    flush_done_strobe(RADIX'(1) << p, over);
    release_at = boundary_at_or_after(over);
    expect_enabled_at(p, release_at, "first port released");
    wait_live("after two releases");

    enables[p] = 1'b0;
    enables[q] = 1'b0;
    apply_enables(enables, at);
    enables = '1;
    apply_enables(enables, at);
    wait_cycles($urandom % CELL_BEATS);
    flush_done_strobe((RADIX'(1) << p) | (RADIX'(1) << q), over);
    release_at = boundary_at_or_after(over);
    expect_enabled_at(p, release_at, "released together, first port");
    expect_enabled_at(q, release_at, "released together, second port");
    wait_live("after a common release");
    restore_enables();
  endtask

  // A release while the rebuild that the disable started still runs. Groups
  // whose only member is the port spread over the table, so the rebuild must
  // start again to set the ones it has already cleared.
  task automatic test_hold_rebuild();
    int p = $urandom % RADIX;
    logic [RADIX-1:0] only_port;
    logic [RADIX-1:0] enables;
    int groups[$];
    int cleared = 0;
    longint at;
    longint over;
    longint release_at;
    only_port = '0;
    only_port[p] = 1'b1;
    enables = '1;

    for (int g = 1; g < 256; g += 4) begin
      grp_write(g, only_port);
      wait_grp_idle();
      groups.push_back(g);
    end
    check_live_all("before the disable");

    seq_read_busy = 1'b1;
    enables[p] = 1'b0;
    apply_enables(enables, at);
    enables[p] = 1'b1;
    apply_enables(enables, at);
    wait_boundaries(4 + $urandom % 4);
    wait_cycles($urandom % CELL_BEATS);
    flush_done_strobe(RADIX'(1) << p, over);
    release_at = boundary_at_or_after(over);
    while (cycle < release_at) @(negedge clk);
    foreach (groups[i]) if (csr_grp_live[groups[i]] === 1'b0) cleared++;
    $display("release at cycle %0d with %0d of %0d groups of port %0d cleared", release_at,
             cleared, groups.size(), p);
    checks++;
    if (cleared == 0 || cleared == groups.size())
      fail("the release did not fall inside the rebuild");
    expect_enabled_at(p, release_at, "release during the rebuild");
    wait_live("after a release during the rebuild");
    seq_read_busy = 1'b0;
    restore_enables();
  endtask

  task automatic run_hold_tests();
    test_hold_next_apply();
    test_hold_late();
    test_hold_boundary();
    test_hold_cancel();
    test_hold_done_clear();
    test_hold_two_ports();
    test_hold_rebuild();
  endtask

  // Group registers refuse writes while BUSY, every word of them
  task automatic test_group_busy();
    logic [RADIX-1:0] members;
    int g = $urandom % 256;
    members = random_members();
    apply_hold = 1'b1;
    grp_write(g, members);
    expect_error(1'b1, A_GRP_INDEX, 32'(g ^ 8'h55));
    for (int k = 0; k < 4; k++) expect_error(1'b1, A_GRP_DATA + 16'(4 * k), 32'hA5A5_5A5A);
    expect_error(1'b1, A_GRP_CTRL, 32'h1);
    expect_error(1'b1, A_GRP_CTRL, 32'h2);
    expect_read(A_GRP_INDEX, 32'(g), "GRP_INDEX while busy");
    for (int k = 0; k < 4; k++)
      expect_read(A_GRP_DATA + 16'(4 * k), port_word(members, k), "GRP_DATA while busy");
    expect_read(A_GRP_CTRL, 32'h8000_0001, "GRP_CTRL while busy");
    apply_hold = 1'b0;
    wait_grp_idle();
    grp_read_check(g);
  endtask

  // One source of each interrupt bit, as the block sees it
  task automatic raise_irq_event(input int bit_index, input int p);
    case (bit_index)
      0: begin
        voq_ecc_corr_cnt[p*3+:3] = 3'd1;
        voq_ecc_corr_mem[p*3+:3] = 3'd3;
      end
      1: begin
        voq_ecc_uncorr_cnt[p*3+:3] = 3'd1;
        voq_ecc_uncorr_mem[p*3+:3] = 3'd0;
      end
      2: seq_reinit[p] = 1'b1;
      3: begin
        ing_drop[p] = 1'b1;
        ing_drop_rsn[p*4+:4] = 4'd5;
      end
      4: seq_flush_done[p] = 1'b1;
      default: egr_err_drop[p] = 1'b1;
    endcase
  endtask

  task automatic pulse_irq_event(input int bit_index, input int p);
    if (bit_index == 2) begin
      @(negedge clk);
      voq_reinit_req[p] = 1'b1;
      @(negedge clk);
      quiet_events();
      wait_cycles(2);
    end
    @(negedge clk);
    raise_irq_event(bit_index, p);
    @(negedge clk);
    quiet_events();
    wait_cycles(3);
  endtask

  // A W1C write of IRQ_RAW with an event driven lead cycles before its first
  // access cycle. With lead 1 the event reaches IRQ_RAW in the clearing cycle.
  task automatic clear_with_event(input int bit_index, input int p, input int lead);
    if (bit_index == 2) begin
      @(negedge clk);
      voq_reinit_req[p] = 1'b1;
      @(negedge clk);
      quiet_events();
      wait_cycles(2);
    end
    fork
      reg_write(A_IRQ_RAW, 32'(1 << bit_index));
      begin
        // setup cycle is the first negedge in reg_write, access the second
        repeat (2 - lead) @(negedge clk);
        raise_irq_event(bit_index, p);
        @(negedge clk);
        quiet_events();
      end
    join
    wait_cycles(3);
  endtask

  // Every interrupt source raised, masked, enabled and cleared
  task automatic test_irq_sources();
    int p;
    reg_write(A_IRQ_ENABLE, 0);
    m_irq_enable = '0;
    reg_write(A_IRQ_RAW, 32'h3F);
    m_irq_raw = '0;
    for (int b = 0; b < 6; b++) begin
      p = $urandom % RADIX;
      pulse_irq_event(b, p);
      expect_read(A_IRQ_RAW, 32'(1 << b), $sformatf("IRQ_RAW with source %0d", b));
      expect_read(A_IRQ_STATUS, 0, $sformatf("IRQ_STATUS with source %0d masked", b));
      checks++;
      if (irq !== 1'b0) fail($sformatf("irq with source %0d masked", b));

      reg_write(A_IRQ_ENABLE, 32'(1 << b));
      m_irq_enable = 6'(1 << b);
      expect_read(A_IRQ_STATUS, 32'(1 << b), $sformatf("IRQ_STATUS with source %0d enabled", b));
      checks++;
      if (irq !== 1'b1) fail($sformatf("irq low with source %0d enabled", b));

      clear_with_event(b, p, 1);
      expect_read(A_IRQ_RAW, 32'(1 << b), $sformatf("IRQ_RAW %0d after a clear meeting its event", b
                  ));
      checks++;
      if (irq !== 1'b1) fail($sformatf("irq low after a clear meeting event %0d", b));

      clear_with_event(b, p, 2);
      m_irq_raw = '0;
      expect_read(A_IRQ_RAW, 0, $sformatf("IRQ_RAW %0d after an event one cycle before the clear", b
                  ));
      checks++;
      if (irq !== 1'b0) fail($sformatf("irq high after clearing source %0d", b));
      check_status_regs();
      for (int k = 0; k < 4; k++) begin
        reg_write(A_FLUSH_DONE + 16'(4 * k), 32'hFFFF_FFFF);
      end
      m_flush_done = '0;
    end

    // Not interrupt sources: a disable's own reinitialization, an
    // uncorrectable error outside the data memory
    @(negedge clk);
    seq_reinit[0] = 1'b1;
    @(negedge clk);
    quiet_events();
    @(negedge clk);
    voq_ecc_uncorr_cnt[2:0] = 3'd1;
    voq_ecc_uncorr_mem[2:0] = 3'd1;
    @(negedge clk);
    quiet_events();
    wait_cycles(3);
    expect_read(A_IRQ_RAW, 0, "IRQ_RAW after a disable and a link error");
    reg_write(A_IRQ_ENABLE, 0);
    m_irq_enable = '0;
  endtask

  // Two memories of one input in one cycle, and ECC reports at several inputs
  task automatic test_ecc_counts();
    int p = RADIX - 1;
    int q = RADIX / 2;
    logic [31:0] corr_before;
    logic [31:0] uncorr_before;
    corr_before   = m_count[p][12];
    uncorr_before = m_count[p][13];

    // Data and cell link words corrected together, a header and a packet
    // link word uncorrectable together: the data and header words are named
    @(negedge clk);
    voq_ecc_corr_cnt[p*3+:3] = 3'd2;
    voq_ecc_corr_mem[p*3+:3] = 3'd0;
    voq_ecc_corr_addr[p*11+:11] = 11'h7F3;
    voq_ecc_uncorr_cnt[p*3+:3] = 3'd2;
    voq_ecc_uncorr_mem[p*3+:3] = 3'd2;
    voq_ecc_uncorr_addr[p*11+:11] = 11'h03C;
    @(negedge clk);
    quiet_events();
    wait_cycles(3);
    expect_read(A_STATS + 16'(64 * p + 4 * 12), corr_before + 2, "ECC_CORR after two memories");
    expect_read(A_STATS + 16'(64 * p + 4 * 13), uncorr_before + 2, "ECC_UNCORR after two memories");
    expect_read(A_CORR_LOG, 32'h8000_0000 | (32'(p) << 16) | 32'h7F3, "ECC_CORR_LOG, data word");
    expect_read(A_UNCORR_LOG, 32'h8000_0000 | (32'd2 << 24) | (32'(p) << 16) | 32'h03C,
                "ECC_UNCORR_LOG, header word");

    // Counts at two inputs in back-to-back cycles, the lower input logged
    for (int t = 0; t < 3; t++) begin
      @(negedge clk);
      voq_ecc_corr_cnt[p*3+:3] = 3'(7 - t);
      voq_ecc_corr_mem[p*3+:3] = 3'd1;
      voq_ecc_corr_cnt[q*3+:3] = 3'(1 + t);
      voq_ecc_corr_mem[q*3+:3] = 3'(4 - t);
      voq_ecc_corr_addr[q*11+:11] = 11'(100 * t);
      voq_ecc_uncorr_cnt[q*3+:3] = 3'd5;
      voq_ecc_uncorr_mem[q*3+:3] = 3'd4;
      voq_ecc_uncorr_addr[q*11+:11] = 11'h400 + 11'(t);
    end
    @(negedge clk);
    quiet_events();
    wait_cycles(3);
    for (int port = 0; port < RADIX; port += (port == 0) ? q : RADIX - 1 - q)
      for (int k = 12; k < 14; k++)
        expect_read(A_STATS + 16'(64 * port + 4 * k), m_count[port][k], $sformatf(
                    "port %0d counter %0d after ECC bursts", port, k));
    check_status_regs();
  endtask

  // Back-to-back flush reports of one input, and single events in
  // consecutive cycles at every port
  task automatic test_flush_counts();
    int p = $urandom % RADIX;
    int sum = 0;
    for (int t = 0; t < 6; t++) begin
      @(negedge clk);
      voq_flush_valid[p] = 1'b1;
      voq_flush_cells[p*ING_CNT_W+:ING_CNT_W] = ING_CNT_W'((t == 2) ? ING_CELLS : 1 + $urandom % 9);
      sum += voq_flush_cells[p*ING_CNT_W+:ING_CNT_W];
      voq_flush_valid[RADIX-1-p] = (t % 2 == 0);
      voq_flush_cells[(RADIX-1-p)*ING_CNT_W+:ING_CNT_W] = ING_CNT_W'(t + 1);
      voq_mc_retire = '1;
      egr_discard = '1;
    end
    @(negedge clk);
    quiet_events();
    wait_cycles(3);
    $display("flush reports of port %0d in 6 cycles: %0d cells", p, sum);
    check_counters();
  endtask

  // FLUSH_DONE: a set in the clearing cycle wins, bits above RADIX stay zero
  task automatic test_flush_done_clear();
    int p = $urandom % RADIX;
    pulse_irq_event(4, p);
    fork
      reg_write(A_FLUSH_DONE + 16'(4 * (p / 32)), 32'hFFFF_FFFF);
      begin
        @(negedge clk);
        seq_flush_done[p] = 1'b1;
        @(negedge clk);
        quiet_events();
      end
    join
    wait_cycles(3);
    check_status_regs();
    reg_write(A_FLUSH_DONE + 16'(4 * (p / 32)), 32'hFFFF_FFFF);
    m_flush_done[p] = 1'b0;
    for (int k = 0; k < 4; k++)
      expect_read(A_FLUSH_DONE + 16'(4 * k), port_word(m_flush_done, k), "FLUSH_DONE after clear");
    reg_write(A_IRQ_RAW, 32'h3F);
    m_irq_raw = '0;
  endtask

  // Reset in the middle of an access returns every register to its reset value
  task automatic test_mid_reset();
    fork
      begin
        @(negedge clk);
        psel   = 1'b1;
        paddr  = A_STATS;
        pwrite = 1'b0;
        @(negedge clk);
        penable = 1'b1;
        rst_n   = 1'b0;
        model_reset();
        repeat (3) begin
          @(negedge clk);
          checks++;
          if (pready !== 1'b0) fail("pready high in reset");
        end
        psel = 1'b0;
        penable = 1'b0;
        rst_n = 1'b1;
      end
    join
    test_reset_values();
  endtask

  initial begin
    int seed;
    string only;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", only)) only = "";
    void'($urandom(seed));
    model_reset();
    quiet_events();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (only != "") begin
      case (only)
        "hold_next_apply": test_hold_next_apply();
        "hold_late": test_hold_late();
        "hold_boundary": test_hold_boundary();
        "hold_cancel": test_hold_cancel();
        "hold_done_clear": test_hold_done_clear();
        "hold_two_ports": test_hold_two_ports();
        "hold_rebuild": test_hold_rebuild();
        default: fail($sformatf("no test named %s", only));
      endcase
      check_status_regs();
      $display("%0d checks, %0d errors", checks, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    test_reset_values();
    test_errors();
    test_shadow_apply();
    test_group_table();
    test_live_walk();
    test_counters();
    test_read_during_event();
    test_logs_irq();
    test_decode_sweep();
    test_read_only_writes();
    test_group_busy();
    test_apply_cycle();
    run_hold_tests();
    test_irq_sources();
    test_ecc_counts();
    test_flush_counts();
    test_flush_done_clear();
    test_counters();
    test_wrap();
    test_counters();
    test_mid_reset();

    $display("%0d checks, %0d errors, at most %0d wait states", checks, errors, max_waits_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
