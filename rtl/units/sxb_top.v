// Sullana-XBAR top level. It only instantiates the units and wires them, and
// rejects an illegal parameter set at elaboration.
module sxb_top #(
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

    // Ingress AXI4-Stream slaves
    input  wire [         RADIX-1:0] s_axis_tvalid,
    output wire [         RADIX-1:0] s_axis_tready,
    input  wire [  RADIX*DATA_W-1:0] s_axis_tdata,
    input  wire [RADIX*DATA_W/8-1:0] s_axis_tkeep,
    input  wire [         RADIX-1:0] s_axis_tlast,
    input  wire [       RADIX*9-1:0] s_axis_tdest,
    input  wire [       RADIX*3-1:0] s_axis_tuser,

    // Egress AXI4-Stream masters
    output wire [         RADIX-1:0] m_axis_tvalid,
    input  wire [         RADIX-1:0] m_axis_tready,
    output wire [  RADIX*DATA_W-1:0] m_axis_tdata,
    output wire [RADIX*DATA_W/8-1:0] m_axis_tkeep,
    output wire [         RADIX-1:0] m_axis_tlast,
    output wire [       RADIX*8-1:0] m_axis_tdest,
    output wire [       RADIX*4-1:0] m_axis_tuser,

    // APB4 slave
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [15:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire irq
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

sxb_param_check #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_param_check ();

  // Cell-time phase, and its copies for the egress units
  localparam integer PHASE_GROUP = 8;
  localparam integer PHASE_GROUPS = (RADIX + PHASE_GROUP - 1) / PHASE_GROUP;
  wire [PHASE_W-1:0] seq_phase;
  wire [PHASE_GROUPS*PHASE_W-1:0] seq_phase_group;

  // Active configuration and group table
  wire [RADIX-1:0] csr_port_en;
  localparam CFG_COPY_PORTS = 8;
  localparam CFG_COPIES = (RADIX + CFG_COPY_PORTS - 1) / CFG_COPY_PORTS;
  wire [CFG_COPIES*RADIX-1:0] csr_port_en_copy;
  wire [CFG_COPIES*NUM_GROUPS-1:0] csr_grp_live_copy;
  wire [NUM_CLASSES*ING_CNT_W-1:0] csr_thresh;
  wire [NUM_CLASSES*WEIGHT_W-1:0] csr_weight;
  wire [RADIX-1:0] csr_grp_members;
  wire csr_grp_wr_pend;
  wire seq_cfg_apply;
  wire seq_grp_rd;
  wire [GROUP_W-1:0] seq_grp_idx;

  // Ingress to buffer, per port
  wire [RADIX-1:0] ing_alloc;
  wire [RADIX-1:0] ing_alloc_first;
  wire [RADIX*CLASS_W-1:0] ing_alloc_class;
  wire [RADIX-1:0] ing_wr_valid;
  wire [RADIX*ING_CELL_W-1:0] ing_wr_cell;
  wire [RADIX*WORD_IDX_W-1:0] ing_wr_word;
  wire [RADIX*WORD_W-1:0] ing_wr_data;
  wire [RADIX-1:0] ing_hdr_we;
  wire [RADIX*ING_CELL_W-1:0] ing_hdr_cell;
  wire [RADIX*HDR_W-1:0] ing_hdr_data;
  wire [RADIX-1:0] ing_commit;
  wire [RADIX-1:0] ing_abort;
  wire [RADIX-1:0] ing_abort_keep;
  wire [RADIX-1:0] ing_pkt_mc;
  wire [RADIX*GROUP_W-1:0] ing_pkt_dest;
  wire [RADIX*CLASS_W-1:0] ing_pkt_class;
  wire [RADIX*LEN_W-1:0] ing_pkt_cells;
  wire [RADIX-1:0] ing_rx_pkt;
  wire [RADIX-1:0] ing_drop;
  wire [RADIX*DROP_RSN_W-1:0] ing_drop_rsn;

  // Buffer to ingress
  wire [RADIX-1:0] voq_ready;
  wire [RADIX-1:0] voq_free_valid;
  wire [RADIX*ING_CELL_W-1:0] voq_free_cell;
  wire [RADIX-1:0] voq_free_next_valid;
  wire [RADIX*ING_CELL_W-1:0] voq_free_next_cell;
  wire [RADIX*NUM_CLASSES*ING_CNT_W-1:0] voq_class_cells;
  wire [RADIX-1:0] voq_wr_ready;

  // Buffer to tile rows
  wire [RADIX-1:0] voq_evt_valid;
  wire [RADIX-1:0] voq_evt_enq;
  wire [RADIX-1:0] voq_evt_len;
  wire [RADIX*PORT_W-1:0] voq_evt_out;
  wire [RADIX*CLASS_W-1:0] voq_evt_class;
  wire [RADIX*LEN_W-1:0] voq_evt_cells;

  // Multicast admission requests, two lanes per input
  wire [2*RADIX-1:0] voq_adm_req;
  wire [2*RADIX*CLASS_W-1:0] voq_adm_class;
  wire [2*RADIX*GROUP_W-1:0] voq_adm_group;
  wire [2*RADIX*LEN_W-1:0] voq_adm_len;

  // Admission result, broadcast
  wire seq_adm_valid;
  wire [PORT_W-1:0] seq_adm_in;
  wire seq_adm_lane;
  wire [CLASS_W-1:0] seq_adm_class;
  wire [LEN_W-1:0] seq_adm_len;
  wire [RADIX-1:0] seq_adm_fanout;
  wire [PORT_CNT_W-1:0] seq_adm_cnt;
  wire seq_adm_retire;
  // Holds set by an admission, seen only by the reference model
  // verilator lint_off UNUSEDSIGNAL
  wire seq_adm_hold;
  // verilator lint_on UNUSEDSIGNAL

  // Buffer to crossbar
  wire [RADIX-1:0] voq_xb_valid;
  wire [RADIX-1:0] voq_xb_sop;
  wire [RADIX*DATA_W-1:0] voq_xb_data;
  wire [RADIX*HDR_W-1:0] voq_xb_hdr;

  // Buffer errors and events
  wire [RADIX-1:0] voq_reinit_req;
  wire [RADIX*ECC_CNT_W-1:0] voq_ecc_corr_cnt;
  wire [RADIX*ECC_MEM_W-1:0] voq_ecc_corr_mem;
  wire [RADIX*ECC_ADDR_W-1:0] voq_ecc_corr_addr;
  wire [RADIX*ECC_CNT_W-1:0] voq_ecc_uncorr_cnt;
  wire [RADIX*ECC_MEM_W-1:0] voq_ecc_uncorr_mem;
  wire [RADIX*ECC_ADDR_W-1:0] voq_ecc_uncorr_addr;
  wire [RADIX-1:0] voq_flush_valid;
  wire [RADIX*ING_CNT_W-1:0] voq_flush_cells;
  wire [RADIX-1:0] voq_mc_retire;

  // Scheduler to tiles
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

  // Tiles to scheduler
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
  wire [RADIX-1:0] xpt_row_acc_first;
  wire [RADIX*LEN_W-1:0] xpt_row_acc_len;
  wire [RADIX-1:0] xpt_row_acc_lane;
  wire [RADIX*CLASS_W-1:0] xpt_row_acc_class;
  wire [RADIX*PORT_W-1:0] xpt_row_acc_out;
  wire [RADIX*PORT_CNT_W-1:0] xpt_row_acc_cnt;
  wire [2*RADIX-1:0] xpt_row_adm_free;

  // Matching for the current cell time
  wire [RADIX-1:0] seq_deq_valid;
  wire [RADIX-1:0] seq_deq_mc;
  wire [RADIX*CLASS_W-1:0] seq_deq_class;
  wire [RADIX*PORT_W-1:0] seq_deq_out;
  wire [RADIX*PORT_CNT_W-1:0] seq_deq_cnt;
  wire [RADIX-1:0] seq_xb_valid;
  wire [RADIX*PORT_W-1:0] seq_xb_src;

  // Flush, purge and reinitialization
  wire [RADIX-1:0] seq_reinit;
  wire seq_flush_valid;
  wire [PORT_W-1:0] seq_flush_port;
  wire seq_purge_valid;
  wire [PORT_W-1:0] seq_purge_src;
  wire [RADIX-1:0] seq_flush_done;
  wire seq_walk_valid;
  wire [PORT_W-1:0] seq_walk_row;
  wire [RADIX*4-1:0] xpt_walk_owed;
  wire [4*LEN_W-1:0] xpt_walk_len;
  wire [RADIX*6-1:0] xpt_row_flush_adj;

  // Crossbar to egress
  wire [RADIX-1:0] xb_eg_valid;
  wire [RADIX-1:0] xb_eg_sop;
  wire [RADIX*DATA_W-1:0] xb_eg_data;
  wire [RADIX*HDR_W-1:0] xb_eg_hdr;

  // Egress to scheduler and statistics
  wire [RADIX-1:0] egr_cred_valid;
  wire [RADIX*CRED_W-1:0] egr_cred_cnt;
  wire [RADIX-1:0] egr_tx_pkt;
  wire [RADIX-1:0] egr_err_drop;
  wire [RADIX-1:0] egr_discard;
  wire [RADIX-1:0] egr_flush_busy;

  genvar port;
  generate
    for (port = 0; port < RADIX; port = port + 1) begin : g_port
      sxb_ing #(
          .PORT_ID(port),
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
          .seq_reinit(seq_reinit[port]),
          .s_tvalid(s_axis_tvalid[port]),
          .s_tready(s_axis_tready[port]),
          .s_tdata(s_axis_tdata[port*DATA_W+:DATA_W]),
          .s_tkeep(s_axis_tkeep[port*BEAT_BYTES+:BEAT_BYTES]),
          .s_tlast(s_axis_tlast[port]),
          .s_tdest(s_axis_tdest[port*TDEST_IN_W+:TDEST_IN_W]),
          .s_tuser(s_axis_tuser[port*TUSER_IN_W+:TUSER_IN_W]),
          .csr_port_en(csr_port_en_copy[(port/CFG_COPY_PORTS)*RADIX+:RADIX]),
          .csr_grp_live(csr_grp_live_copy[(port/CFG_COPY_PORTS)*NUM_GROUPS+:NUM_GROUPS]),
          .csr_thresh(csr_thresh),
          .voq_ready(voq_ready[port]),
          .voq_free_valid(voq_free_valid[port]),
          .voq_free_cell(voq_free_cell[port*ING_CELL_W+:ING_CELL_W]),
          .voq_free_next_valid(voq_free_next_valid[port]),
          .voq_free_next_cell(voq_free_next_cell[port*ING_CELL_W+:ING_CELL_W]),
          .voq_class_cells(voq_class_cells[port*NUM_CLASSES*ING_CNT_W+:NUM_CLASSES*ING_CNT_W]),
          .voq_wr_ready(voq_wr_ready[port]),
          .ing_alloc(ing_alloc[port]),
          .ing_alloc_first(ing_alloc_first[port]),
          .ing_alloc_class(ing_alloc_class[port*CLASS_W+:CLASS_W]),
          .ing_wr_valid(ing_wr_valid[port]),
          .ing_wr_cell(ing_wr_cell[port*ING_CELL_W+:ING_CELL_W]),
          .ing_wr_word(ing_wr_word[port*WORD_IDX_W+:WORD_IDX_W]),
          .ing_wr_data(ing_wr_data[port*WORD_W+:WORD_W]),
          .ing_hdr_we(ing_hdr_we[port]),
          .ing_hdr_cell(ing_hdr_cell[port*ING_CELL_W+:ING_CELL_W]),
          .ing_hdr_data(ing_hdr_data[port*HDR_W+:HDR_W]),
          .ing_commit(ing_commit[port]),
          .ing_abort(ing_abort[port]),
          .ing_abort_keep(ing_abort_keep[port]),
          .ing_pkt_mc(ing_pkt_mc[port]),
          .ing_pkt_dest(ing_pkt_dest[port*GROUP_W+:GROUP_W]),
          .ing_pkt_class(ing_pkt_class[port*CLASS_W+:CLASS_W]),
          .ing_pkt_cells(ing_pkt_cells[port*LEN_W+:LEN_W]),
          .ing_rx_pkt(ing_rx_pkt[port]),
          .ing_drop(ing_drop[port]),
          .ing_drop_rsn(ing_drop_rsn[port*DROP_RSN_W+:DROP_RSN_W])
      );

      sxb_voq #(
          .PORT_ID(port),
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
          .ing_alloc(ing_alloc[port]),
          .ing_alloc_first(ing_alloc_first[port]),
          .ing_alloc_class(ing_alloc_class[port*CLASS_W+:CLASS_W]),
          .ing_wr_valid(ing_wr_valid[port]),
          .ing_wr_cell(ing_wr_cell[port*ING_CELL_W+:ING_CELL_W]),
          .ing_wr_word(ing_wr_word[port*WORD_IDX_W+:WORD_IDX_W]),
          .ing_wr_data(ing_wr_data[port*WORD_W+:WORD_W]),
          .ing_hdr_we(ing_hdr_we[port]),
          .ing_hdr_cell(ing_hdr_cell[port*ING_CELL_W+:ING_CELL_W]),
          .ing_hdr_data(ing_hdr_data[port*HDR_W+:HDR_W]),
          .ing_commit(ing_commit[port]),
          .ing_abort(ing_abort[port]),
          .ing_abort_keep(ing_abort_keep[port]),
          .ing_pkt_mc(ing_pkt_mc[port]),
          .ing_pkt_dest(ing_pkt_dest[port*GROUP_W+:GROUP_W]),
          .ing_pkt_class(ing_pkt_class[port*CLASS_W+:CLASS_W]),
          .ing_pkt_cells(ing_pkt_cells[port*LEN_W+:LEN_W]),
          .voq_ready(voq_ready[port]),
          .voq_free_valid(voq_free_valid[port]),
          .voq_free_cell(voq_free_cell[port*ING_CELL_W+:ING_CELL_W]),
          .voq_free_next_valid(voq_free_next_valid[port]),
          .voq_free_next_cell(voq_free_next_cell[port*ING_CELL_W+:ING_CELL_W]),
          .voq_class_cells(voq_class_cells[port*NUM_CLASSES*ING_CNT_W+:NUM_CLASSES*ING_CNT_W]),
          .voq_wr_ready(voq_wr_ready[port]),
          .voq_evt_valid(voq_evt_valid[port]),
          .voq_evt_enq(voq_evt_enq[port]),
          .voq_evt_len(voq_evt_len[port]),
          .voq_evt_out(voq_evt_out[port*PORT_W+:PORT_W]),
          .voq_evt_class(voq_evt_class[port*CLASS_W+:CLASS_W]),
          .voq_evt_cells(voq_evt_cells[port*LEN_W+:LEN_W]),
          .voq_adm_req(voq_adm_req[port*2+:2]),
          .voq_adm_class(voq_adm_class[port*2*CLASS_W+:2*CLASS_W]),
          .voq_adm_group(voq_adm_group[port*2*GROUP_W+:2*GROUP_W]),
          .voq_adm_len(voq_adm_len[port*2*LEN_W+:2*LEN_W]),
          .seq_adm_valid(seq_adm_valid),
          .seq_adm_in(seq_adm_in),
          .seq_adm_lane(seq_adm_lane),
          .seq_adm_cnt(seq_adm_cnt),
          .seq_adm_len(seq_adm_len),
          .seq_adm_retire(seq_adm_retire),
          .seq_deq_valid(seq_deq_valid[port]),
          .seq_deq_mc(seq_deq_mc[port]),
          .seq_deq_class(seq_deq_class[port*CLASS_W+:CLASS_W]),
          .seq_deq_out(seq_deq_out[port*PORT_W+:PORT_W]),
          .seq_deq_cnt(seq_deq_cnt[port*PORT_CNT_W+:PORT_CNT_W]),
          .xpt_row_acc_valid(xpt_row_acc_valid[port]),
          .xpt_row_acc_mc(xpt_row_acc_mc[port]),
          .xpt_row_acc_first(xpt_row_acc_first[port]),
          .xpt_row_acc_out(xpt_row_acc_out[port*PORT_W+:PORT_W]),
          .xpt_row_acc_class(xpt_row_acc_class[port*CLASS_W+:CLASS_W]),
          .xpt_row_acc_len(xpt_row_acc_len[port*LEN_W+:LEN_W]),
          .voq_xb_valid(voq_xb_valid[port]),
          .voq_xb_sop(voq_xb_sop[port]),
          .voq_xb_data(voq_xb_data[port*DATA_W+:DATA_W]),
          .voq_xb_hdr(voq_xb_hdr[port*HDR_W+:HDR_W]),
          .seq_reinit(seq_reinit[port]),
          .seq_flush_valid(seq_flush_valid),
          .seq_flush_port(seq_flush_port),
          .xpt_row_flush_adj(xpt_row_flush_adj[port*6+:6]),
          .voq_reinit_req(voq_reinit_req[port]),
          .voq_ecc_corr_cnt(voq_ecc_corr_cnt[port*ECC_CNT_W+:ECC_CNT_W]),
          .voq_ecc_corr_mem(voq_ecc_corr_mem[port*ECC_MEM_W+:ECC_MEM_W]),
          .voq_ecc_corr_addr(voq_ecc_corr_addr[port*ECC_ADDR_W+:ECC_ADDR_W]),
          .voq_ecc_uncorr_cnt(voq_ecc_uncorr_cnt[port*ECC_CNT_W+:ECC_CNT_W]),
          .voq_ecc_uncorr_mem(voq_ecc_uncorr_mem[port*ECC_MEM_W+:ECC_MEM_W]),
          .voq_ecc_uncorr_addr(voq_ecc_uncorr_addr[port*ECC_ADDR_W+:ECC_ADDR_W]),
          .voq_flush_valid(voq_flush_valid[port]),
          .voq_flush_cells(voq_flush_cells[port*ING_CNT_W+:ING_CNT_W]),
          .voq_mc_retire(voq_mc_retire[port])
      );

      sxb_egr #(
          .PORT_ID(port),
          .RADIX(RADIX),
          .DATA_W(DATA_W),
          .CELL_BEATS(CELL_BEATS),
          .NUM_CLASSES(NUM_CLASSES),
          .ITERATIONS(ITERATIONS),
          .ING_CELLS(ING_CELLS),
          .EGR_CELLS(EGR_CELLS),
          .MAX_PKT_BYTES(MAX_PKT_BYTES)
      ) u_egr (
          .clk(clk),
          .rst_n(rst_n),
          .seq_phase(seq_phase_group[(port/PHASE_GROUP)*PHASE_W+:PHASE_W]),
          .csr_port_en(csr_port_en[port]),
          .xb_eg_valid(xb_eg_valid[port]),
          .xb_eg_sop(xb_eg_sop[port]),
          .xb_eg_data(xb_eg_data[port*DATA_W+:DATA_W]),
          .xb_eg_hdr(xb_eg_hdr[port*HDR_W+:HDR_W]),
          .seq_purge_valid(seq_purge_valid),
          .seq_purge_src(seq_purge_src),
          .m_tvalid(m_axis_tvalid[port]),
          .m_tready(m_axis_tready[port]),
          .m_tdata(m_axis_tdata[port*DATA_W+:DATA_W]),
          .m_tkeep(m_axis_tkeep[port*BEAT_BYTES+:BEAT_BYTES]),
          .m_tlast(m_axis_tlast[port]),
          .m_tdest(m_axis_tdest[port*TDEST_OUT_W+:TDEST_OUT_W]),
          .m_tuser(m_axis_tuser[port*TUSER_OUT_W+:TUSER_OUT_W]),
          .egr_cred_valid(egr_cred_valid[port]),
          .egr_cred_cnt(egr_cred_cnt[port*CRED_W+:CRED_W]),
          .egr_tx_pkt(egr_tx_pkt[port]),
          .egr_err_drop(egr_err_drop[port]),
          .egr_discard(egr_discard[port]),
          .egr_flush_busy(egr_flush_busy[port])
      );
    end
  endgenerate

  sxb_xpt #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_xpt (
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
      .xpt_row_acc_first(xpt_row_acc_first),
      .xpt_row_acc_len(xpt_row_acc_len),
      .seq_walk_valid(seq_walk_valid),
      .seq_walk_row(seq_walk_row),
      .xpt_walk_owed(xpt_walk_owed),
      .xpt_walk_len(xpt_walk_len),
      .xpt_row_flush_adj(xpt_row_flush_adj)
  );

  sxb_seq #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(seq_phase),
      .seq_phase_group(seq_phase_group),
      .csr_port_en(csr_port_en),
      .csr_weight(csr_weight),
      .seq_cfg_apply(seq_cfg_apply),
      .seq_grp_rd(seq_grp_rd),
      .seq_grp_idx(seq_grp_idx),
      .csr_grp_members(csr_grp_members),
      .csr_grp_wr_pend(csr_grp_wr_pend),
      .voq_adm_req(voq_adm_req),
      .voq_adm_class(voq_adm_class),
      .voq_adm_group(voq_adm_group),
      .voq_adm_len(voq_adm_len),
      .voq_reinit_req(voq_reinit_req),
      .egr_flush_busy(egr_flush_busy),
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
      .seq_walk_valid(seq_walk_valid),
      .seq_walk_row(seq_walk_row),
      .xpt_walk_owed(xpt_walk_owed),
      .xpt_walk_len(xpt_walk_len)
  );

  sxb_xbar #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .seq_phase(seq_phase),
      .seq_xb_valid(seq_xb_valid),
      .seq_xb_src(seq_xb_src),
      .voq_xb_valid(voq_xb_valid),
      .voq_xb_sop(voq_xb_sop),
      .voq_xb_data(voq_xb_data),
      .voq_xb_hdr(voq_xb_hdr),
      .xb_eg_valid(xb_eg_valid),
      .xb_eg_sop(xb_eg_sop),
      .xb_eg_data(xb_eg_data),
      .xb_eg_hdr(xb_eg_hdr)
  );

  sxb_csr #(
      .RADIX(RADIX),
      .DATA_W(DATA_W),
      .CELL_BEATS(CELL_BEATS),
      .NUM_CLASSES(NUM_CLASSES),
      .ITERATIONS(ITERATIONS),
      .ING_CELLS(ING_CELLS),
      .EGR_CELLS(EGR_CELLS),
      .MAX_PKT_BYTES(MAX_PKT_BYTES)
  ) u_csr (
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
      .csr_grp_live_copy(csr_grp_live_copy),
      .seq_grp_rd(seq_grp_rd),
      .seq_grp_idx(seq_grp_idx),
      .csr_grp_members(csr_grp_members),
      .csr_grp_wr_pend(csr_grp_wr_pend),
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

endmodule
