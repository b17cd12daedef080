// Multicast group table with its valid bits and the live-group vector. The
// sequencer owns the read port whenever it reads, and it leaves the apply cycle
// free while a software write is pending, so the write goes in at that apply.
// Software reads and the live walk take the remaining cycles. The walk
// recomputes every live bit from the active enables after an apply that
// changed them, one entry per free cycle.
module sxb_csr_grp #(
    parameter RADIX = 64,
    parameter DATA_W = 128,
    parameter CELL_BEATS = 8,
    // verilator lint_off UNUSEDPARAM
    parameter NUM_CLASSES = 4,
    parameter ITERATIONS = 4,
    parameter ING_CELLS = 128,
    parameter EGR_CELLS = 256,
    parameter MAX_PKT_BYTES = 9216
    // verilator lint_on UNUSEDPARAM
) (
    input wire clk,
    input wire rst_n,

    // Sequencer side
    input wire seq_cfg_apply,
    input wire seq_grp_rd,
    input wire [7:0] seq_grp_idx,
    output wire [RADIX-1:0] csr_grp_members,
    output wire [255:0] csr_grp_live,

    // Enables now and after this cycle, walk restart
    input wire [RADIX-1:0] grp_port_en,
    input wire [RADIX-1:0] grp_port_en_next,
    input wire grp_walk_start,

    // Software commands
    input wire grp_cmd_write,
    input wire grp_cmd_read,
    input wire [7:0] grp_cmd_index,
    input wire [RADIX-1:0] grp_cmd_data,
    output wire grp_write_pending,
    output wire grp_read_pending,
    output wire grp_rd_done,
    output wire [RADIX-1:0] grp_rd_data
);

  `include "sxb_consts.vh"
  `include "sxb_defs.vh"

  reg wr_pend_q;
  reg rd_pend_q;
  reg rd_wait_q;
  reg walk_active_q;
  reg [GROUP_W-1:0] walk_idx_q;
  reg walk_wait_q;
  reg [GROUP_W-1:0] walk_wait_idx_q;
  reg rd_valid_q;
  reg [NUM_GROUPS-1:0] entry_valid_q;
  reg [NUM_GROUPS-1:0] live_q;

  wire tbl_write;
  wire port_free;
  wire sw_rd_issue;
  wire walk_issue;
  wire ram_en;
  wire [GROUP_W-1:0] ram_addr;
  wire [RADIX-1:0] ram_rdata;
  wire [RADIX-1:0] entry_members;
  wire write_live;
  wire walk_live;

  // Port arbitration
  assign tbl_write = wr_pend_q && seq_cfg_apply && !seq_grp_rd;
  assign port_free = !seq_grp_rd && !tbl_write;
  assign sw_rd_issue = rd_pend_q && !rd_wait_q && port_free;
  assign walk_issue = walk_active_q && port_free && !sw_rd_issue;
  assign ram_en = seq_grp_rd || tbl_write || sw_rd_issue || walk_issue;
  assign ram_addr = seq_grp_rd ? seq_grp_idx : (tbl_write || sw_rd_issue) ? grp_cmd_index :
      walk_idx_q;

  sxb_ram_sp #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(RADIX)
  ) u_table (
      .clk  (clk),
      .en   (ram_en),
      .we   (tbl_write),
      .addr (ram_addr),
      .wdata(grp_cmd_data),
      .rdata(ram_rdata)
  );

  // Entry valid bits. The valid bit of every reader is looked up in parallel,
  // and the port's owner only picks one.
  wire other_valid_bit = sw_rd_issue ? entry_valid_q[grp_cmd_index] : entry_valid_q[walk_idx_q];
  wire read_valid_bit = seq_grp_rd ? entry_valid_q[seq_grp_idx] : other_valid_bit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= {NUM_GROUPS{1'b0}};
      rd_valid_q <= 1'b0;
    end else begin
      if (tbl_write) begin
        entry_valid_q[grp_cmd_index] <= 1'b1;
      end
      if (ram_en && !tbl_write) begin
        rd_valid_q <= read_valid_bit;
      end
    end
  end

  assign entry_members = ram_rdata & {RADIX{rd_valid_q}};

  // Software commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pend_q <= 1'b0;
      rd_pend_q <= 1'b0;
      rd_wait_q <= 1'b0;
    end else begin
      if (grp_cmd_write) begin
        wr_pend_q <= 1'b1;
      end else if (tbl_write) begin
        wr_pend_q <= 1'b0;
      end

      if (grp_cmd_read) begin
        rd_pend_q <= 1'b1;
      end else if (rd_wait_q) begin
        rd_pend_q <= 1'b0;
      end

      rd_wait_q <= sw_rd_issue;
    end
  end

  // Live walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_idx_q <= {GROUP_W{1'b0}};
      walk_wait_q <= 1'b0;
      walk_wait_idx_q <= {GROUP_W{1'b0}};
    end else begin
      if (grp_walk_start) begin
        walk_active_q <= 1'b1;
        walk_idx_q <= {GROUP_W{1'b0}};
      end else if (walk_issue) begin
        walk_idx_q <= walk_idx_q + 1'b1;
        if (&walk_idx_q) begin
          walk_active_q <= 1'b0;
        end
      end

      walk_wait_q <= walk_issue;
      if (walk_issue) begin
        walk_wait_idx_q <= walk_idx_q;
      end
    end
  end

  // Live bits
  assign write_live = |(grp_cmd_data & grp_port_en_next);
  assign walk_live  = |(entry_members & grp_port_en);

  // A table write and a walk result for one entry can meet in one cycle. The
  // write goes last so that its fresh members win.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= {NUM_GROUPS{1'b0}};
    end else begin
      if (walk_wait_q) begin
        live_q[walk_wait_idx_q] <= walk_live;
      end
      if (tbl_write) begin
        live_q[grp_cmd_index] <= write_live;
      end
    end
  end

  assign csr_grp_members = entry_members;
  assign csr_grp_live = live_q;
  assign grp_write_pending = wr_pend_q;
  assign grp_read_pending = rd_pend_q;
  assign grp_rd_done = rd_wait_q;
  assign grp_rd_data = entry_members;

endmodule
