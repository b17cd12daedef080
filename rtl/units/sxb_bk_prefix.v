// Brent-Kung prefix OR of bit vectors, element 0 first
//
// Every OR node is its own module so that synthesis can keep the network's
// depth. Left flat, it shares nodes into a ripple chain once its layout
// estimate, which leaves out paths between kept tiles, says the step meets.
module sxb_bk_prefix #(
    parameter COUNT = 64,
    parameter KEY_W = 1
) (
    input  wire [COUNT*KEY_W-1:0] bk_key,
    output wire [COUNT*KEY_W-1:0] bk_prefix
);

  localparam LEVELS = (COUNT > 1) ? $clog2(COUNT) : 1;

  // The node values of every level; level 0 holds the keys
  wire [COUNT*KEY_W-1:0] bk_up  [0:LEVELS];
  wire [COUNT*KEY_W-1:0] bk_down[0:LEVELS];

  assign bk_up[0] = bk_key;

  genvar level;
  genvar node;

  // Up sweep
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_up
      for (node = 0; node < COUNT; node = node + 1) begin : g_node
        if (((node + 1) % (2 << level)) == 0) begin : g_merge
          sxb_bk_node #(
              .KEY_W(KEY_W)
          ) u_node (
              .node_low (bk_up[level][(node-(1<<level))*KEY_W+:KEY_W]),
              .node_high(bk_up[level][node*KEY_W+:KEY_W]),
              .node_out (bk_up[level+1][node*KEY_W+:KEY_W])
          );
        end else begin : g_pass
          assign bk_up[level+1][node*KEY_W+:KEY_W] = bk_up[level][node*KEY_W+:KEY_W];
        end
      end
    end
  endgenerate

  // Down sweep, from the widest span to single steps
  assign bk_down[LEVELS] = bk_up[LEVELS];

  generate
    for (level = LEVELS - 1; level >= 0; level = level - 1) begin : g_down
      for (node = 0; node < COUNT; node = node + 1) begin : g_node
        if ((level < LEVELS - 1) && (node >= (2 << level)) &&
            (((node + 1) % (2 << level)) == (1 << level))) begin : g_merge
          sxb_bk_node #(
              .KEY_W(KEY_W)
          ) u_node (
              .node_low (bk_down[level+1][(node-(1<<level))*KEY_W+:KEY_W]),
              .node_high(bk_down[level+1][node*KEY_W+:KEY_W]),
              .node_out (bk_down[level][node*KEY_W+:KEY_W])
          );
        end else begin : g_pass
          assign bk_down[level][node*KEY_W+:KEY_W] = bk_down[level+1][node*KEY_W+:KEY_W];
        end
      end
    end
  endgenerate

  assign bk_prefix = bk_down[0];

endmodule
