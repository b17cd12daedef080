// AXI4-Stream source for one ingress port, fed with packet descriptors
module sxb_axis_source #(
    parameter DATA_W = 128
) (
    input wire clk,
    input wire rst_n,
    output logic tvalid,
    input wire tready,
    output logic [DATA_W-1:0] tdata,
    output logic [DATA_W/8-1:0] tkeep,
    output logic tlast,
    output logic [8:0] tdest,
    output logic [2:0] tuser
);

  localparam BEAT_BYTES = DATA_W / 8;
  localparam LANES = DATA_W / 64;

  // Descriptor queue
  int q_id[$];
  int q_bytes[$];
  int q_dest[$];
  int q_class[$];
  int q_keep_fault[$];
  int q_gap[$];

  // Packet in progress
  bit busy;
  int cur_id;
  int cur_bytes;
  int cur_dest;
  int cur_class;
  int cur_keep_fault;
  int beat;
  int gap_left;

  int bubble_pct;
  int sent_packets;
  int sent_beats;
  logic [31:0] rng;

  function automatic logic [63:0] mix64(input logic [63:0] x);
    x = x ^ (x >> 33);
    x = x * 64'hff51afd7ed558ccd;
    x = x ^ (x >> 33);
    x = x * 64'hc4ceb9fe1a85ec53;
    x = x ^ (x >> 33);
    return x;
  endfunction

  function automatic logic [31:0] next_rng();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  task automatic push(input int id, input int bytes, input int dest, input int cls,
                      input int keep_fault, input int gap);
    q_id.push_back(id);
    q_bytes.push_back(bytes);
    q_dest.push_back(dest);
    q_class.push_back(cls);
    q_keep_fault.push_back(keep_fault);
    q_gap.push_back(gap);
  endtask

  task automatic configure(input int seed, input int bubbles);
    rng = seed * 32'h9e3779b9 + 32'h1234567;
    if (rng == 0) rng = 1;
    bubble_pct = bubbles;
  endtask

  function automatic int pending();
    return q_id.size() + (busy ? 1 : 0);
  endfunction

  task automatic drop_all();
    q_id.delete();
    q_bytes.delete();
    q_dest.delete();
    q_class.delete();
    q_keep_fault.delete();
    q_gap.delete();
  endtask

  initial begin
    rng = 32'h2545f491;
    bubble_pct = 0;
  end

  // Beat driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
      tdata  <= '0;
      tkeep  <= '0;
      tdest  <= '0;
      tuser  <= '0;
      busy = 1'b0;
      beat = 0;
      gap_left = 0;
    end else begin
      if (tvalid && tready) begin
        sent_beats++;
        if (tlast) begin
          busy = 1'b0;
          sent_packets++;
        end else begin
          beat++;
        end
      end

      if (!(tvalid && !tready)) begin
        tvalid <= 1'b0;
        tlast  <= 1'b0;
        if (!busy && q_id.size() != 0) begin
          cur_id = q_id.pop_front();
          cur_bytes = q_bytes.pop_front();
          cur_dest = q_dest.pop_front();
          cur_class = q_class.pop_front();
          cur_keep_fault = q_keep_fault.pop_front();
          gap_left = q_gap.pop_front();
          beat = 0;
          busy = 1'b1;
        end
        if (busy) begin
          if (gap_left > 0) begin
            gap_left--;
          end else
          if (bubble_pct != 0 && (next_rng() % 100) < bubble_pct) begin
          end else begin
            drive_beat();
          end
        end
      end
    end
  end

  task automatic drive_beat();
    int remaining;
    bit last;
    logic [DATA_W/8-1:0] keep;
    logic [DATA_W-1:0] data;
    remaining = cur_bytes - beat * BEAT_BYTES;
    last = (remaining <= BEAT_BYTES);
    keep = '1;
    if (last) keep = keep >> (BEAT_BYTES - remaining);
    if (beat == cur_keep_fault) begin
      // Malformed TKEEP: a hole in a full beat, a gap or nothing on a last beat
      if (!last) keep[BEAT_BYTES-1] = 1'b0;
      else if (remaining > 1) keep[0] = 1'b0;
      else keep = '0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      data[lane*64+:64] = mix64({cur_id[31:0], beat[23:0], lane[7:0]});
    end
    tvalid <= 1'b1;
    tlast  <= last;
    tkeep  <= keep;
    tdata  <= data;
    // TDEST and TUSER only count on the first beat, so later beats carry junk
    if (beat == 0) begin
      tdest <= cur_dest[8:0];
      tuser <= cur_class[2:0];
    end else begin
      tdest <= next_rng();
      tuser <= next_rng();
    end
  endtask

endmodule
