// Register block: APB4 slave, shadow configuration, group table, statistics.
// Every access is decoded in its first access cycle and answered with pready
// one cycle later, except statistics reads, which take one more cycle through
// the counter read mux. Shadow enables, weights and thresholds move to the
// active outputs together at the sequencer's apply strobe, except that the
// enable of a port whose flush still runs waits for the flush to end.
module sxb_csr #(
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

    // APB4 slave
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr,
    output wire irq,

    // Active configuration
    input wire seq_cfg_apply,
    output wire [RADIX-1:0] csr_port_en,
    output wire [NUM_CLASSES * 8-1:0] csr_weight,
    output wire [NUM_CLASSES * ($clog2(ING_CELLS + 1))-1:0] csr_thresh,
    output wire [((RADIX + 7) / 8) * RADIX-1:0] csr_port_en_copy,
    output wire [((RADIX + 7) / 8) * 256-1:0] csr_grp_live_copy,

    // Group table read port
    input wire seq_grp_rd,
    input wire [7:0] seq_grp_idx,
    output wire [RADIX-1:0] csr_grp_members,
    output wire csr_grp_wr_pend,

    // Events
    input wire [RADIX-1:0] ing_rx_pkt,
    input wire [RADIX-1:0] ing_drop,
    input wire [RADIX * 4-1:0] ing_drop_rsn,
    input wire [RADIX-1:0] egr_tx_pkt,
    input wire [RADIX-1:0] egr_err_drop,
    input wire [RADIX-1:0] egr_discard,
    input wire [RADIX-1:0] voq_flush_valid,
    input wire [RADIX * ($clog2(ING_CELLS + 1))-1:0] voq_flush_cells,
    input wire [RADIX-1:0] voq_mc_retire,
    input wire [RADIX * 3-1:0] voq_ecc_corr_cnt,
    input wire [RADIX * 3-1:0] voq_ecc_corr_mem,
    input wire [RADIX * 11-1:0] voq_ecc_corr_addr,
    input wire [RADIX * 3-1:0] voq_ecc_uncorr_cnt,
    input wire [RADIX * 3-1:0] voq_ecc_uncorr_mem,
    input wire [RADIX * 11-1:0] voq_ecc_uncorr_addr,
    input wire [RADIX-1:0] voq_reinit_req,
    input wire [RADIX-1:0] seq_reinit,
    input wire [RADIX-1:0] seq_flush_done
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"
  `include "sxb_regs.vh"

  localparam MAX_PORTS = 128;
  localparam THRESH_FIELD_W = 10;
  localparam LOG_PORT_W = 7;
  localparam LOG_ADDR_W = ECC_ADDR_W;
  localparam STAT_WORD_W = PORT_W + 4;
  localparam CLASS_IDX_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam [31:0] STATS_END = {16'd0, REG_STATS_BASE} + RADIX * {16'd0, REG_STATS_STRIDE};
  localparam [31:0] ING_CELLS_WORD = ING_CELLS;
  localparam [ING_CNT_W-1:0] THRESH_RESET = ING_CELLS_WORD[ING_CNT_W-1:0];
  localparam [THRESH_FIELD_W-1:0] THRESH_FIELD_RESET = ING_CELLS_WORD[THRESH_FIELD_W-1:0];
  localparam [WEIGHT_W-1:0] WEIGHT_RESET = 1;

  // Parameter words
  localparam [31:0] CONFIG0_VALUE = (RADIX % 256) | (NUM_CLASSES << 8) | (ITERATIONS << 12) |
      (CELL_BEATS << 16) | ((DATA_W / 8) << 24);
  localparam [31:0] CONFIG1_VALUE = (ING_CELLS % 1024) | ((EGR_CELLS % 1024) << 16);
  localparam [31:0] CONFIG2_VALUE = (MAX_PKT_BYTES % 65536) | ((MAX_PKT_CELLS % 512) << 16);

  // Events arrive from every port across the die, so they are registered once
  // before they count. Counters, logs and IRQ_RAW follow their inputs a cycle late.
  reg [RADIX-1:0] ev_rx_pkt_q;
  reg [RADIX-1:0] ev_drop_q;
  reg [RADIX*DROP_RSN_W-1:0] ev_drop_rsn_q;
  reg [RADIX-1:0] ev_tx_pkt_q;
  reg [RADIX-1:0] ev_egr_err_q;
  reg [RADIX-1:0] ev_discard_q;
  reg [RADIX-1:0] ev_flush_valid_q;
  reg [RADIX*ING_CNT_W-1:0] ev_flush_cells_q;
  reg [RADIX-1:0] ev_mc_retire_q;
  reg [RADIX*ECC_CNT_W-1:0] ev_corr_cnt_q;
  reg [RADIX*ECC_MEM_W-1:0] ev_corr_mem_q;
  reg [RADIX*LOG_ADDR_W-1:0] ev_corr_addr_q;
  reg [RADIX*ECC_CNT_W-1:0] ev_uncorr_cnt_q;
  reg [RADIX*ECC_MEM_W-1:0] ev_uncorr_mem_q;
  reg [RADIX*LOG_ADDR_W-1:0] ev_uncorr_addr_q;
  reg [RADIX-1:0] ev_reinit_req_q;
  reg [RADIX-1:0] ev_reinit_q;
  reg [RADIX-1:0] ev_flush_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_rx_pkt_q <= {RADIX{1'b0}};
      ev_drop_q <= {RADIX{1'b0}};
      ev_drop_rsn_q <= {(RADIX * DROP_RSN_W) {1'b0}};
      ev_tx_pkt_q <= {RADIX{1'b0}};
      ev_egr_err_q <= {RADIX{1'b0}};
      ev_discard_q <= {RADIX{1'b0}};
      ev_flush_valid_q <= {RADIX{1'b0}};
      ev_flush_cells_q <= {(RADIX * ING_CNT_W) {1'b0}};
      ev_mc_retire_q <= {RADIX{1'b0}};
      ev_corr_cnt_q <= {(RADIX * ECC_CNT_W) {1'b0}};
      ev_corr_mem_q <= {(RADIX * ECC_MEM_W) {1'b0}};
      ev_corr_addr_q <= {(RADIX * LOG_ADDR_W) {1'b0}};
      ev_uncorr_cnt_q <= {(RADIX * ECC_CNT_W) {1'b0}};
      ev_uncorr_mem_q <= {(RADIX * ECC_MEM_W) {1'b0}};
      ev_uncorr_addr_q <= {(RADIX * LOG_ADDR_W) {1'b0}};
      ev_reinit_req_q <= {RADIX{1'b0}};
      ev_reinit_q <= {RADIX{1'b0}};
      ev_flush_done_q <= {RADIX{1'b0}};
    end else begin
      ev_rx_pkt_q <= ing_rx_pkt;
      ev_drop_q <= ing_drop;
      ev_drop_rsn_q <= ing_drop_rsn;
      ev_tx_pkt_q <= egr_tx_pkt;
      ev_egr_err_q <= egr_err_drop;
      ev_discard_q <= egr_discard;
      ev_flush_valid_q <= voq_flush_valid;
      ev_flush_cells_q <= voq_flush_cells;
      ev_mc_retire_q <= voq_mc_retire;
      ev_corr_cnt_q <= voq_ecc_corr_cnt;
      ev_corr_mem_q <= voq_ecc_corr_mem;
      ev_corr_addr_q <= voq_ecc_corr_addr;
      ev_uncorr_cnt_q <= voq_ecc_uncorr_cnt;
      ev_uncorr_mem_q <= voq_ecc_uncorr_mem;
      ev_uncorr_addr_q <= voq_ecc_uncorr_addr;
      ev_reinit_req_q <= voq_reinit_req;
      ev_reinit_q <= seq_reinit;
      ev_flush_done_q <= seq_flush_done;
    end
  end

  // Ports with an ECC report this cycle
  reg [RADIX-1:0] ev_corr;
  reg [RADIX-1:0] ev_uncorr;

  integer port;
  always @(*) begin
    for (port = 0; port < RADIX; port = port + 1) begin
      ev_corr[port]   = |ev_corr_cnt_q[port*ECC_CNT_W+:ECC_CNT_W];
      ev_uncorr[port] = |ev_uncorr_cnt_q[port*ECC_CNT_W+:ECC_CNT_W];
    end
  end

  // Address decode
  wire apb_access;
  wire apb_start;
  wire apb_done;
  wire [31:0] wr_mask;
  wire [15:0] stat_offset;
  wire unused_bits;
  wire [1:0] word_sel;
  wire [2:0] class_sel;
  wire hit_id;
  wire hit_config0;
  wire hit_config1;
  wire hit_config2;
  wire hit_ctrl;
  wire hit_status;
  wire hit_irq_raw;
  wire hit_irq_enable;
  wire hit_irq_status;
  wire hit_grp_index;
  wire hit_grp_ctrl;
  wire hit_grp_data;
  wire hit_port_en;
  wire hit_port_en_active;
  wire hit_flush_done;
  wire hit_weight;
  wire hit_thresh;
  wire hit_corr_log;
  wire hit_uncorr_log;
  wire hit_drop_log;
  wire hit_stats;
  wire hit_any;
  wire hit_read_only;
  wire hit_grp_reg;
  wire grp_busy;
  wire access_err;
  wire reg_write;

  assign word_sel = paddr[3:2];
  assign class_sel = paddr[4:2];
  assign stat_offset = paddr - REG_STATS_BASE;
  assign unused_bits = ^{pprot, stat_offset};

  assign hit_id = paddr == REG_ID;
  assign hit_config0 = paddr == REG_CONFIG0;
  assign hit_config1 = paddr == REG_CONFIG1;
  assign hit_config2 = paddr == REG_CONFIG2;
  assign hit_ctrl = paddr == REG_CTRL;
  assign hit_status = paddr == REG_STATUS;
  assign hit_irq_raw = paddr == REG_IRQ_RAW;
  assign hit_irq_enable = paddr == REG_IRQ_ENABLE;
  assign hit_irq_status = paddr == REG_IRQ_STATUS;
  assign hit_grp_index = paddr == REG_GRP_INDEX;
  assign hit_grp_ctrl = paddr == REG_GRP_CTRL;
  assign hit_grp_data = (paddr[15:4] == REG_GRP_DATA0[15:4]) && (paddr[1:0] == 2'b00);
  assign hit_port_en = (paddr[15:4] == REG_PORT_EN0[15:4]) && (paddr[1:0] == 2'b00);
  assign hit_port_en_active = (paddr[15:4] == REG_PORT_EN_ACTIVE0[15:4]) && (paddr[1:0] == 2'b00);
  assign hit_flush_done = (paddr[15:4] == REG_FLUSH_DONE0[15:4]) && (paddr[1:0] == 2'b00);
  assign hit_weight = (paddr[15:5] == REG_WEIGHT0[15:5]) && (paddr[1:0] == 2'b00);
  assign hit_thresh = (paddr[15:5] == REG_THRESH0[15:5]) && (paddr[1:0] == 2'b00);
  assign hit_corr_log = paddr == REG_ECC_CORR_LOG;
  assign hit_uncorr_log = paddr == REG_ECC_UNCORR_LOG;
  assign hit_drop_log = paddr == REG_DROP_LOG;
  assign hit_stats = (paddr >= REG_STATS_BASE) && ({16'd0, paddr} < STATS_END) && (paddr[1:0] == 2'b00);

  assign hit_any = hit_id || hit_config0 || hit_config1 || hit_config2 || hit_ctrl ||
      hit_status || hit_irq_raw || hit_irq_enable || hit_irq_status || hit_grp_index ||
      hit_grp_ctrl || hit_grp_data || hit_port_en || hit_port_en_active || hit_flush_done ||
      hit_weight || hit_thresh || hit_corr_log || hit_uncorr_log || hit_drop_log || hit_stats;
  assign hit_read_only = hit_id || hit_config0 || hit_config1 || hit_config2 || hit_status ||
      hit_irq_status || hit_port_en_active || hit_stats;
  assign hit_grp_reg = hit_grp_index || hit_grp_ctrl || hit_grp_data;

  assign access_err = !hit_any || (pwrite && hit_read_only) || (pwrite && hit_grp_reg && grp_busy);

  assign wr_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // APB handshake
  reg acc_busy_q;
  reg stat_wait_q;
  reg rsp_stats_q;
  reg pready_q;
  reg pslverr_q;
  reg [31:0] prdata_q;
  reg [31:0] rd_value;
  wire [31:0] stat_rd_data;

  assign apb_access = psel && penable;
  assign apb_start  = apb_access && !acc_busy_q;
  assign apb_done   = apb_access && pready_q;
  assign reg_write  = apb_start && pwrite && !access_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_busy_q <= 1'b0;
      stat_wait_q <= 1'b0;
      rsp_stats_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= 32'd0;
    end else if (!apb_access || apb_done) begin
      acc_busy_q <= 1'b0;
      stat_wait_q <= 1'b0;
      rsp_stats_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= 32'd0;
    end else if (apb_start) begin
      acc_busy_q <= 1'b1;
      if (hit_stats && !pwrite) begin
        stat_wait_q <= 1'b1;
      end else begin
        pready_q  <= 1'b1;
        pslverr_q <= access_err;
        prdata_q  <= (pwrite || access_err) ? 32'd0 : rd_value;
      end
    end else if (stat_wait_q) begin
      stat_wait_q <= 1'b0;
      rsp_stats_q <= 1'b1;
      pready_q <= 1'b1;
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = rsp_stats_q ? stat_rd_data : prdata_q;

  // Shadow and active configuration
  reg [RADIX-1:0] port_en_shadow_q;
  reg [RADIX-1:0] port_en_active_q;
  reg [WEIGHT_W-1:0] weight_shadow_q[0:NUM_CLASSES-1];
  reg [WEIGHT_W-1:0] weight_active_q[0:NUM_CLASSES-1];
  reg [THRESH_FIELD_W-1:0] thresh_shadow_q[0:NUM_CLASSES-1];
  reg [ING_CNT_W-1:0] thresh_active_q[0:NUM_CLASSES-1];
  reg apply_pending_q;
  reg [RADIX-1:0] flush_running_q;
  reg [RADIX-1:0] enable_held_q;
  wire apply_now;
  wire [RADIX-1:0] enable_release;
  wire [RADIX-1:0] port_en_apply;
  wire [RADIX-1:0] port_en_next;

  // An enable applied while the port's flush runs is held until the first
  // apply strobe at or after the cycle FLUSH_DONE is set. A release needs no
  // CTRL.APPLY, so the active enables and their copies load at every strobe.
  assign apply_now = seq_cfg_apply && apply_pending_q;
  assign enable_release = enable_held_q & ~flush_running_q;
  assign port_en_apply = apply_pending_q ? port_en_shadow_q & ~flush_running_q :
      port_en_active_q | enable_release;
  assign port_en_next = seq_cfg_apply ? port_en_apply : port_en_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_pending_q <= 1'b0;
    end else if (reg_write && hit_ctrl && pstrb[0] && pwdata[CTRL_APPLY_BIT]) begin
      apply_pending_q <= 1'b1;
    end else if (apply_now) begin
      apply_pending_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en_shadow_q <= {RADIX{1'b1}};
    end else if (reg_write && hit_port_en) begin
      for (port = 0; port < RADIX; port = port + 1) begin
        if ((port / 32) == {30'd0, word_sel} && wr_mask[port%32]) begin
          port_en_shadow_q[port] <= pwdata[port%32];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en_active_q <= {RADIX{1'b1}};
    end else if (seq_cfg_apply) begin
      port_en_active_q <= port_en_apply;
    end
  end

  // A flush ends on the registered done event, in the edge that sets
  // FLUSH_DONE, so an apply in the cycle the bit first reads 1 releases. The
  // event rather than the bit ends it, because software may clear the bit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_running_q <= {RADIX{1'b0}};
      enable_held_q   <= {RADIX{1'b0}};
    end else begin
      flush_running_q <= (flush_running_q & ~ev_flush_done_q) | (port_en_active_q & ~port_en_next);
      if (seq_cfg_apply) begin
        enable_held_q <= (apply_pending_q ? port_en_shadow_q : enable_held_q) & flush_running_q;
      end
    end
  end

  genvar cls;
  generate
    for (cls = 0; cls < NUM_CLASSES; cls = cls + 1) begin : g_class
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          weight_shadow_q[cls] <= WEIGHT_RESET;
          thresh_shadow_q[cls] <= THRESH_FIELD_RESET;
        end else if (reg_write && class_sel == cls) begin
          if (hit_weight && pstrb[0]) begin
            weight_shadow_q[cls] <= pwdata[WEIGHT_W-1:0];
          end
          if (hit_thresh) begin
            if (pstrb[0]) begin
              thresh_shadow_q[cls][7:0] <= pwdata[7:0];
            end
            if (pstrb[1]) begin
              thresh_shadow_q[cls][THRESH_FIELD_W-1:8] <= pwdata[THRESH_FIELD_W-1:8];
            end
          end
        end
      end

      // A threshold above the buffer size acts as the buffer size
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          weight_active_q[cls] <= WEIGHT_RESET;
          thresh_active_q[cls] <= THRESH_RESET;
        end else if (apply_now) begin
          weight_active_q[cls] <= weight_shadow_q[cls];
          if (thresh_shadow_q[cls] > THRESH_FIELD_RESET) begin
            thresh_active_q[cls] <= THRESH_RESET;
          end else begin
            thresh_active_q[cls] <= thresh_shadow_q[cls][ING_CNT_W-1:0];
          end
        end
      end

      assign csr_weight[cls*WEIGHT_W+:WEIGHT_W]   = weight_active_q[cls];
      assign csr_thresh[cls*ING_CNT_W+:ING_CNT_W] = thresh_active_q[cls];
    end
  endgenerate

  assign csr_port_en = port_en_active_q;

  // Copies for the ingress ports, one per group of eight, so that no
  // register drives every port. The enable copies load with the active
  // enables. The live bits are copied a cycle after the group table sets
  // them.
  localparam COPY_PORTS = 8;
  localparam COPIES = (RADIX + COPY_PORTS - 1) / COPY_PORTS;

  wire [NUM_GROUPS-1:0] csr_grp_live;
  reg [COPIES*RADIX-1:0] port_en_copy_q;
  reg [COPIES*NUM_GROUPS-1:0] grp_live_copy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en_copy_q  <= {(COPIES * RADIX) {1'b1}};
      grp_live_copy_q <= {(COPIES * NUM_GROUPS) {1'b0}};
    end else begin
      if (seq_cfg_apply) begin
        port_en_copy_q <= {COPIES{port_en_apply}};
      end
      grp_live_copy_q <= {COPIES{csr_grp_live}};
    end
  end

  assign csr_port_en_copy  = port_en_copy_q;
  assign csr_grp_live_copy = grp_live_copy_q;

  // Group table registers
  reg [GROUP_W-1:0] grp_index_q;
  reg [RADIX-1:0] grp_data_q;
  wire grp_cmd_write;
  wire grp_cmd_read;
  wire grp_write_pending;
  wire grp_read_pending;
  wire grp_rd_done;
  wire [RADIX-1:0] grp_rd_data;

  assign grp_busy = grp_write_pending || grp_read_pending;
  assign csr_grp_wr_pend = grp_write_pending;
  assign grp_cmd_write = reg_write && hit_grp_ctrl && pstrb[0] && pwdata[GRP_CTRL_WRITE_BIT];
  assign grp_cmd_read = reg_write && hit_grp_ctrl && pstrb[0] && pwdata[GRP_CTRL_READ_BIT] &&
      !pwdata[GRP_CTRL_WRITE_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_index_q <= {GROUP_W{1'b0}};
    end else if (reg_write && hit_grp_index && pstrb[0]) begin
      grp_index_q <= pwdata[GROUP_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_data_q <= {RADIX{1'b0}};
    end else if (grp_rd_done) begin
      grp_data_q <= grp_rd_data;
    end else if (reg_write && hit_grp_data) begin
      for (port = 0; port < RADIX; port = port + 1) begin
        if ((port / 32) == {30'd0, word_sel} && wr_mask[port%32]) begin
          grp_data_q[port] <= pwdata[port%32];
        end
      end
    end
  end

  sxb_csr_grp #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_grp (
      .clk(clk),
      .rst_n(rst_n),
      .seq_cfg_apply(seq_cfg_apply),
      .seq_grp_rd(seq_grp_rd),
      .seq_grp_idx(seq_grp_idx),
      .csr_grp_members(csr_grp_members),
      .csr_grp_live(csr_grp_live),
      .grp_port_en(port_en_active_q),
      .grp_port_en_next(port_en_next),
      .grp_walk_start(seq_cfg_apply && (port_en_apply != port_en_active_q)),
      .grp_cmd_write(grp_cmd_write),
      .grp_cmd_read(grp_cmd_read),
      .grp_cmd_index(grp_index_q),
      .grp_cmd_data(grp_data_q),
      .grp_write_pending(grp_write_pending),
      .grp_read_pending(grp_read_pending),
      .grp_rd_done(grp_rd_done),
      .grp_rd_data(grp_rd_data)
  );

  // Lowest reporting port of each log
  reg [RADIX-1:0] corr_first;
  reg [RADIX-1:0] uncorr_first;
  reg [RADIX-1:0] drop_first;
  reg [LOG_PORT_W-1:0] corr_port;
  reg [LOG_PORT_W-1:0] uncorr_port;
  reg [LOG_PORT_W-1:0] drop_port;
  reg [ECC_MEM_W-1:0] corr_mem;
  reg [ECC_MEM_W-1:0] uncorr_mem;
  reg [LOG_ADDR_W-1:0] corr_addr;
  reg [LOG_ADDR_W-1:0] uncorr_addr;
  reg [DROP_RSN_W-1:0] drop_rsn;
  reg corr_seen;
  reg uncorr_seen;
  reg drop_seen;

  always @(*) begin
    corr_seen   = 1'b0;
    uncorr_seen = 1'b0;
    drop_seen   = 1'b0;
    for (port = 0; port < RADIX; port = port + 1) begin
      corr_first[port] = ev_corr[port] && !corr_seen;
      uncorr_first[port] = ev_uncorr[port] && !uncorr_seen;
      drop_first[port] = ev_drop_q[port] && !drop_seen;
      corr_seen = corr_seen || ev_corr[port];
      uncorr_seen = uncorr_seen || ev_uncorr[port];
      drop_seen = drop_seen || ev_drop_q[port];
    end
  end

  // One-hot selects of the log fields
  always @(*) begin
    corr_port = {LOG_PORT_W{1'b0}};
    uncorr_port = {LOG_PORT_W{1'b0}};
    drop_port = {LOG_PORT_W{1'b0}};
    corr_mem = {ECC_MEM_W{1'b0}};
    uncorr_mem = {ECC_MEM_W{1'b0}};
    corr_addr = {LOG_ADDR_W{1'b0}};
    uncorr_addr = {LOG_ADDR_W{1'b0}};
    drop_rsn = {DROP_RSN_W{1'b0}};
    for (port = 0; port < RADIX; port = port + 1) begin
      corr_port = corr_port | ({LOG_PORT_W{corr_first[port]}} & port[LOG_PORT_W-1:0]);
      uncorr_port = uncorr_port | ({LOG_PORT_W{uncorr_first[port]}} & port[LOG_PORT_W-1:0]);
      drop_port = drop_port | ({LOG_PORT_W{drop_first[port]}} & port[LOG_PORT_W-1:0]);
      corr_mem = corr_mem |
          ({ECC_MEM_W{corr_first[port]}} & ev_corr_mem_q[port*ECC_MEM_W+:ECC_MEM_W]);
      uncorr_mem = uncorr_mem |
          ({ECC_MEM_W{uncorr_first[port]}} & ev_uncorr_mem_q[port*ECC_MEM_W+:ECC_MEM_W]);
      corr_addr = corr_addr |
          ({LOG_ADDR_W{corr_first[port]}} & ev_corr_addr_q[port*LOG_ADDR_W+:LOG_ADDR_W]);
      uncorr_addr = uncorr_addr |
          ({LOG_ADDR_W{uncorr_first[port]}} & ev_uncorr_addr_q[port*LOG_ADDR_W+:LOG_ADDR_W]);
      drop_rsn = drop_rsn |
          ({DROP_RSN_W{drop_first[port]}} & ev_drop_rsn_q[port*DROP_RSN_W+:DROP_RSN_W]);
    end
  end

  // Logs
  reg [31:0] corr_log_q;
  reg [31:0] uncorr_log_q;
  reg [31:0] drop_log_q;
  wire log_clear;

  assign log_clear = reg_write && pstrb[3] && pwdata[LOG_VALID_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_log_q   <= 32'd0;
      uncorr_log_q <= 32'd0;
      drop_log_q   <= 32'd0;
    end else begin
      if (corr_seen) begin
        corr_log_q <= (32'd1 << LOG_VALID_BIT) | ({29'd0, corr_mem} << LOG_MEM_LSB) |
            ({25'd0, corr_port} << LOG_PORT_LSB) | ({21'd0, corr_addr} << LOG_ADDR_LSB);
      end else if (log_clear && hit_corr_log) begin
        corr_log_q[LOG_VALID_BIT] <= 1'b0;
      end

      if (uncorr_seen) begin
        uncorr_log_q <= (32'd1 << LOG_VALID_BIT) | ({29'd0, uncorr_mem} << LOG_MEM_LSB) |
            ({25'd0, uncorr_port} << LOG_PORT_LSB) | ({21'd0, uncorr_addr} << LOG_ADDR_LSB);
      end else if (log_clear && hit_uncorr_log) begin
        uncorr_log_q[LOG_VALID_BIT] <= 1'b0;
      end

      if (drop_seen) begin
        drop_log_q <= (32'd1 << LOG_VALID_BIT) | ({25'd0, drop_port} << LOG_PORT_LSB) |
            ({28'd0, drop_rsn} << LOG_REASON_LSB);
      end else if (log_clear && hit_drop_log) begin
        drop_log_q[LOG_VALID_BIT] <= 1'b0;
      end
    end
  end

  // Inputs owed a reinitialization for a memory error. A port disable
  // reinitializes its own input too, and that one must not raise IRQ_REINIT.
  reg  [RADIX-1:0] reinit_owed_q;
  wire [RADIX-1:0] reinit_err_done;

  assign reinit_err_done = ev_reinit_q & (reinit_owed_q | ev_reinit_req_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reinit_owed_q <= {RADIX{1'b0}};
    end else begin
      reinit_owed_q <= (reinit_owed_q & ~ev_reinit_q) | ev_reinit_req_q;
    end
  end

  // Interrupts
  reg [IRQ_W-1:0] irq_raw_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg irq_q;
  reg [IRQ_W-1:0] irq_set;
  reg [IRQ_W-1:0] irq_raw_next;
  reg [IRQ_W-1:0] irq_enable_next;
  reg [RADIX-1:0] uncorr_data;

  // A report names the data memory whenever data is among the memories it
  // counts, so the mem field alone tells a data error from one that reinitializes.
  always @(*) begin
    for (port = 0; port < RADIX; port = port + 1) begin
      uncorr_data[port] = ev_uncorr[port] &&
          (ev_uncorr_mem_q[port*ECC_MEM_W+:ECC_MEM_W] == ECC_MEM_DATA);
    end

    irq_set = {IRQ_W{1'b0}};
    irq_set[IRQ_ECC_CORR] = |ev_corr;
    irq_set[IRQ_ECC_UNCORR] = |uncorr_data;
    irq_set[IRQ_REINIT] = |reinit_err_done;
    irq_set[IRQ_DROP] = |ev_drop_q;
    irq_set[IRQ_FLUSH_DONE] = |ev_flush_done_q;
    irq_set[IRQ_EGR_ERR] = |ev_egr_err_q;

    irq_raw_next = irq_raw_q;
    if (reg_write && hit_irq_raw) begin
      irq_raw_next = irq_raw_q & ~(pwdata[IRQ_W-1:0] & wr_mask[IRQ_W-1:0]);
    end
    irq_raw_next = irq_raw_next | irq_set;

    irq_enable_next = irq_enable_q;
    if (reg_write && hit_irq_enable) begin
      irq_enable_next = (irq_enable_q & ~wr_mask[IRQ_W-1:0]) |
          (pwdata[IRQ_W-1:0] & wr_mask[IRQ_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_raw_q <= {IRQ_W{1'b0}};
      irq_enable_q <= {IRQ_W{1'b0}};
      irq_q <= 1'b0;
    end else begin
      irq_raw_q <= irq_raw_next;
      irq_enable_q <= irq_enable_next;
      irq_q <= |(irq_raw_next & irq_enable_next);
    end
  end

  assign irq = irq_q;

  // Flush done bits
  reg [RADIX-1:0] flush_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= {RADIX{1'b0}};
    end else begin
      for (port = 0; port < RADIX; port = port + 1) begin
        if (ev_flush_done_q[port]) begin
          flush_done_q[port] <= 1'b1;
        end else if (reg_write && hit_flush_done && (port / 32) == {30'd0, word_sel} &&
                     wr_mask[port%32] && pwdata[port%32]) begin
          flush_done_q[port] <= 1'b0;
        end
      end
    end
  end

  // Read mux
  wire [MAX_PORTS-1:0] port_en_wide;
  wire [MAX_PORTS-1:0] port_en_active_wide;
  wire [MAX_PORTS-1:0] flush_done_wide;
  wire [MAX_PORTS-1:0] grp_data_wide;
  wire class_valid;
  wire [CLASS_IDX_W-1:0] class_idx;

  assign port_en_wide = {{(MAX_PORTS - RADIX) {1'b0}}, port_en_shadow_q};
  assign port_en_active_wide = {{(MAX_PORTS - RADIX) {1'b0}}, port_en_active_q};
  assign flush_done_wide = {{(MAX_PORTS - RADIX) {1'b0}}, flush_done_q};
  assign grp_data_wide = {{(MAX_PORTS - RADIX) {1'b0}}, grp_data_q};
  assign class_valid = {29'd0, class_sel} < NUM_CLASSES;
  assign class_idx = class_sel[CLASS_IDX_W-1:0];

  always @(*) begin
    rd_value = 32'd0;
    if (hit_id) rd_value = ID_VALUE;
    if (hit_config0) rd_value = CONFIG0_VALUE;
    if (hit_config1) rd_value = CONFIG1_VALUE;
    if (hit_config2) rd_value = CONFIG2_VALUE;
    if (hit_status) begin
      rd_value[STATUS_APPLY_PENDING_BIT] = apply_pending_q;
      rd_value[STATUS_GRP_BUSY_BIT] = grp_busy;
    end
    if (hit_irq_raw) rd_value[IRQ_W-1:0] = irq_raw_q;
    if (hit_irq_enable) rd_value[IRQ_W-1:0] = irq_enable_q;
    if (hit_irq_status) rd_value[IRQ_W-1:0] = irq_raw_q & irq_enable_q;
    if (hit_grp_index) rd_value[GROUP_W-1:0] = grp_index_q;
    if (hit_grp_ctrl) begin
      rd_value[GRP_CTRL_WRITE_BIT] = grp_write_pending;
      rd_value[GRP_CTRL_READ_BIT]  = grp_read_pending;
      rd_value[GRP_CTRL_BUSY_BIT]  = grp_busy;
    end
    if (hit_grp_data) rd_value = grp_data_wide[word_sel*32+:32];
    if (hit_port_en) rd_value = port_en_wide[word_sel*32+:32];
    if (hit_port_en_active) rd_value = port_en_active_wide[word_sel*32+:32];
    if (hit_flush_done) rd_value = flush_done_wide[word_sel*32+:32];
    if (hit_weight && class_valid) rd_value[WEIGHT_W-1:0] = weight_shadow_q[class_idx];
    if (hit_thresh && class_valid) rd_value[THRESH_FIELD_W-1:0] = thresh_shadow_q[class_idx];
    if (hit_corr_log) rd_value = corr_log_q;
    if (hit_uncorr_log) rd_value = uncorr_log_q;
    if (hit_drop_log) rd_value = drop_log_q;
  end

  // Statistics
  sxb_csr_stats #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .stat_rx_pkt(ev_rx_pkt_q),
      .stat_tx_pkt(ev_tx_pkt_q),
      .stat_drop(ev_drop_q),
      .stat_drop_rsn(ev_drop_rsn_q),
      .stat_flush_valid(ev_flush_valid_q),
      .stat_flush_cells(ev_flush_cells_q),
      .stat_egr_err_drop(ev_egr_err_q),
      .stat_ecc_corr_cnt(ev_corr_cnt_q),
      .stat_ecc_uncorr_cnt(ev_uncorr_cnt_q),
      .stat_mc_retire(ev_mc_retire_q),
      .stat_egr_discard(ev_discard_q),
      .stat_rd_start(apb_start && hit_stats && !pwrite),
      .stat_rd_word(stat_offset[STAT_WORD_W+1:2]),
      .stat_rd_data(stat_rd_data)
  );

endmodule
