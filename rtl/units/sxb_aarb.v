// Accept arbiter slice of one input in one crosspoint tile
module sxb_aarb #(
    parameter RADIX = 64
) (
    input wire clk,
    input wire rst_n,
    input wire [$clog2(RADIX)-1:0] aarb_col,

    input wire aarb_step,

    // Grants of the tile
    input wire       garb_uc_q,
    input wire [1:0] garb_mc_q,
    input wire       tile_uc_tier0,

    // Row reduction, prefix and row decision
    output wire [3:0] aarb_vec,
    input  wire [3:0] row_above,
    input  wire [3:0] row_prev,
    input  wire       row_take_uc,
    input  wire [1:0] row_take_mc,

    // Pointer update after an iteration 1 unicast accept in this row
    input wire                     row_upd_valid,
    input wire                     row_upd_tier0,
    input wire [$clog2(RADIX)-1:0] row_upd_out,

    // Accepts, combinational for the request state and registered for reports
    output wire       aarb_acc_uc,
    output wire [1:0] aarb_acc_mc,
    output reg        aarb_acc_uc_q,
    output reg  [1:0] aarb_acc_mc_q
);

  localparam PORT_W = $clog2(RADIX);
  localparam integer LAST_PORT_I = RADIX - 1;
  localparam [PORT_W-1:0] LAST_PORT = LAST_PORT_I[PORT_W-1:0];

  reg aarb_ptr0_q;
  reg aarb_ptrn_q;

  // Key as one bit of four: tier 0 first, then the accept pointer of the tier
  wire aarb_ptr = tile_uc_tier0 ? aarb_ptr0_q : aarb_ptrn_q;
  wire [1:0] aarb_key = {tile_uc_tier0, aarb_ptr};

  assign aarb_vec = {
    garb_uc_q && (aarb_key == 2'd3),
    garb_uc_q && (aarb_key == 2'd2),
    garb_uc_q && (aarb_key == 2'd1),
    garb_uc_q && (aarb_key == 2'd0)
  };
  // First tile of the row with the best key
  assign aarb_acc_uc = aarb_step && row_take_uc && (|(aarb_vec & ~row_above & ~row_prev));
  assign aarb_acc_mc = aarb_step ? (garb_mc_q & row_take_mc) : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aarb_acc_uc_q <= 1'b0;
      aarb_acc_mc_q <= 2'b00;
    end else begin
      aarb_acc_uc_q <= aarb_acc_uc;
      aarb_acc_mc_q <= aarb_acc_mc;
    end
  end

  // Pointer to the slice after the accepted output, all ones when that wraps
  wire [PORT_W:0] aarb_upd_next = {1'b0, row_upd_out} + 1'b1;
  wire aarb_ptr_new = (aarb_upd_next <= {1'b0, aarb_col}) || (row_upd_out == LAST_PORT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aarb_ptr0_q <= 1'b1;
      aarb_ptrn_q <= 1'b1;
    end else if (row_upd_valid) begin
      if (row_upd_tier0) aarb_ptr0_q <= aarb_ptr_new;
      else aarb_ptrn_q <= aarb_ptr_new;
    end
  end

endmodule
