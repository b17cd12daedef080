// Bound checker of sxb_csr

module sxb_csr_chk #(
    parameter RADIX = 64,
    parameter NUM_CLASSES = 4,
    parameter ING_CELLS = 128
) (
    input wire clk,
    input wire rst_n,

    // APB4
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [31:0] prdata,
    input wire pready,
    input wire pslverr,

    // Apply and interrupts
    input wire seq_cfg_apply,
    input wire apply_pending,
    input wire [RADIX-1:0] port_en_shadow,
    input wire [RADIX-1:0] csr_port_en,
    input wire [((RADIX+7)/8)*RADIX-1:0] csr_port_en_copy,
    input wire [NUM_CLASSES*8-1:0] csr_weight,
    input wire [NUM_CLASSES*$clog2(ING_CELLS+1)-1:0] csr_thresh,
    input wire [5:0] irq_raw,
    input wire [5:0] irq_enable,
    input wire [5:0] irq_set,
    input wire irq,

    // Flush done bits
    input wire [RADIX-1:0] flush_done_ev,
    input wire [RADIX-1:0] flush_done,

    // Group table
    input wire seq_grp_rd,
    input wire [7:0] seq_grp_idx,
    input wire [RADIX-1:0] csr_grp_members,
    input wire [255:0] csr_grp_live,
    input wire tbl_write,
    input wire [7:0] tbl_index,
    input wire [RADIX-1:0] tbl_data,
    input wire [RADIX-1:0] port_en_next,
    input wire [RADIX-1:0] grp_port_en,
    input wire walk_active,
    input wire [7:0] walk_idx,
    input wire walk_wait,
    input wire ram_en,
    input wire ram_we,
    input wire [7:0] ram_addr
);

  localparam MAX_WAITS = 4;
  localparam COPIES = (RADIX + 7) / 8;

  // Access length
  int waits;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waits <= 0;
    else if (!(psel && penable) || pready) waits <= 0;
    else waits <= waits + 1;
  end

  // Table contents, kept from the writes the block makes
  logic [RADIX-1:0] table_model[256];
  logic [255:0] table_valid;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_valid <= '0;
    else if (tbl_write) begin
      table_model[tbl_index] <= tbl_data;
      table_valid[tbl_index] <= 1'b1;
    end
  end

  // Expected answers, one cycle on
  logic seq_read_q;
  logic [RADIX-1:0] members_expected;
  logic tbl_write_q;
  logic [7:0] write_index_q;
  logic live_expected;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_read_q  <= 1'b0;
      tbl_write_q <= 1'b0;
    end else begin
      seq_read_q <= seq_grp_rd;
      members_expected <= table_valid[seq_grp_idx] ? table_model[seq_grp_idx] : '0;
      tbl_write_q <= tbl_write;
      write_index_q <= tbl_index;
      live_expected <= |(tbl_data & port_en_next);
    end
  end

  // Running flushes and held enables. A flush runs from the apply that
  // clears a port's enable until the cycle after its done event, in which
  // FLUSH_DONE is set for it.
  logic [RADIX-1:0] flush_running;
  logic [RADIX-1:0] enable_held;
  logic [RADIX-1:0] flush_running_now;
  logic [RADIX-1:0] enable_release;
  logic [RADIX-1:0] flush_done_ev_q;

  assign flush_running_now = flush_running & ~flush_done_ev_q;
  assign enable_release = enable_held & ~flush_running_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_running <= '0;
      enable_held <= '0;
      flush_done_ev_q <= '0;
    end else begin
      flush_done_ev_q <= flush_done_ev;
      flush_running   <= flush_running_now;
      if (seq_cfg_apply && apply_pending) begin
        enable_held   <= port_en_shadow & flush_running_now;
        flush_running <= flush_running_now | (csr_port_en & ~port_en_shadow);
      end else if (seq_cfg_apply) begin
        enable_held <= enable_held & flush_running_now;
      end
    end
  end

  // Live bits the group table gives with the enables in use
  logic [255:0] live_model;
  always_comb
    for (int g = 0; g < 256; g++) live_model[g] = table_valid[g] && |(table_model[g] & csr_port_en);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Slave side of APB4
  a_ready_in_access :
  assert property (pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_err_with_ready :
  assert property (pslverr |-> pready)
  else $error("pslverr without pready");

  a_wait_limit :
  assert property (waits <= MAX_WAITS)
  else $error("more than %0d wait states", MAX_WAITS);

  a_rdata_known :
  assert property (pready && !pwrite |-> !$isunknown(prdata) && !$isunknown(pslverr))
  else $error("unknown read response");

  a_ready_drops :
  assert property (psel && penable && pready |=> !pready)
  else $error("pready held into the next transfer");

  // Master side of APB4, as the block expects it
  a_setup_first :
  assert property ($rose(penable) |-> $past(psel && !penable))
  else $error("access phase without a setup phase");

  a_stable_in_access :
  assert property (psel && penable |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      psel
  ))
  else $error("APB request changed in the access phase");

  // Active configuration moves only at an apply, and held enables only at
  // an apply strobe
  a_active_hold :
  assert property (!(seq_cfg_apply && apply_pending) |=> $stable(csr_weight) && $stable(csr_thresh))
  else $error("active configuration changed without an apply");

  a_enables_hold :
  assert property (!seq_cfg_apply |=> $stable(csr_port_en))
  else $error("enables changed outside an apply strobe");

  a_active_copy :
  assert property (seq_cfg_apply && apply_pending |=> csr_port_en == $past(
      port_en_shadow & ~flush_running_now
  ))
  else $error("apply did not copy the enable shadow, less the ports still flushing");

  a_release :
  assert property (seq_cfg_apply && !apply_pending |=> csr_port_en == $past(
      csr_port_en | enable_release
  ))
  else $error("held enable not released at the first apply strobe after its flush");

  a_flush_keeps_disabled :
  assert property ((flush_running_now & csr_port_en) == '0)
  else $error("port enabled while its flush runs");

  // Every copy of the enables
  a_enable_copies :
  assert property (csr_port_en_copy == {COPIES{csr_port_en}})
  else $error("ingress copy of the enables differs from the active enables");

  a_group_enables :
  assert property (grp_port_en == csr_port_en && (seq_cfg_apply || port_en_next == csr_port_en))
  else $error("group table enables differ from the active enables");

  a_group_next :
  assert property (##1 csr_port_en == $past(port_en_next))
  else $error("next enables of the group table differ from the enables that follow");

  // Any change of the enables starts the live rebuild again from the first
  // entry, and outside a rebuild every live bit is right
  a_rebuild_start :
  assert property (##1 csr_port_en != $past(csr_port_en) |-> walk_active && walk_idx == 8'd0)
  else $error("enables changed without starting the live rebuild");

  a_live_outside_rebuild :
  assert property (!walk_active && !walk_wait |-> csr_grp_live == live_model)
  else $error("live vector wrong outside a rebuild");

  a_pending_cleared :
  assert property (seq_cfg_apply && apply_pending && !(psel && penable && pwrite) |=>
                   !apply_pending)
  else $error("APPLY_PENDING left set by an apply");

  // Interrupt line
  a_irq_status :
  assert property (irq == |(irq_raw & irq_enable))
  else $error("irq differs from IRQ_RAW & IRQ_ENABLE");

  a_irq_event_wins :
  assert property (##1 (irq_raw & $past(irq_set)) == $past(irq_set))
  else $error("an interrupt event did not set its IRQ_RAW bit");

  a_flush_done_event_wins :
  assert property (##1 (flush_done & $past(flush_done_ev)) == $past(flush_done_ev))
  else $error("a flush done event did not set its FLUSH_DONE bit");

  // Group table port
  a_table_write_at_apply :
  assert property (tbl_write |-> seq_cfg_apply && !seq_grp_rd)
  else $error("group table written outside an apply");

  a_seq_read_first :
  assert property (seq_grp_rd |-> ram_en && !ram_we && ram_addr == seq_grp_idx)
  else $error("sequencer read did not get the table port");

  a_seq_read_data :
  assert property (seq_read_q |-> csr_grp_members == members_expected)
  else $error("group read answered with the wrong members");

  a_live_after_write :
  assert property (tbl_write_q |-> csr_grp_live[write_index_q] == live_expected)
  else $error("live bit not updated by a table write");

endmodule

bind sxb_csr sxb_csr_chk #(
    .RADIX(RADIX),
    .NUM_CLASSES(NUM_CLASSES),
    .ING_CELLS(ING_CELLS)
) u_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .seq_cfg_apply(seq_cfg_apply),
    .apply_pending(apply_pending_q),
    .port_en_shadow(port_en_shadow_q),
    .csr_port_en(csr_port_en),
    .csr_port_en_copy(csr_port_en_copy),
    .csr_weight(csr_weight),
    .csr_thresh(csr_thresh),
    .irq_raw(irq_raw_q),
    .irq_enable(irq_enable_q),
    .irq_set(irq_set),
    .irq(irq),
    .flush_done_ev(ev_flush_done_q),
    .flush_done(flush_done_q),
    .seq_grp_rd(seq_grp_rd),
    .seq_grp_idx(seq_grp_idx),
    .csr_grp_members(csr_grp_members),
    .csr_grp_live(csr_grp_live),
    .tbl_write(u_grp.tbl_write),
    .tbl_index(grp_index_q),
    .tbl_data(grp_data_q),
    .port_en_next(port_en_next),
    .grp_port_en(u_grp.grp_port_en),
    .walk_active(u_grp.walk_active_q),
    .walk_idx(u_grp.walk_idx_q),
    .walk_wait(u_grp.walk_wait_q),
    .ram_en(u_grp.ram_en),
    .ram_we(u_grp.tbl_write),
    .ram_addr(u_grp.ram_addr)
);
