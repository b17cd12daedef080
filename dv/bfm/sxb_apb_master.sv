// APB4 master driven by read and write tasks
module sxb_apb_master (
    input wire clk,
    input wire rst_n,
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0] pstrb,
    output logic [2:0] pprot,
    input wire [31:0] prdata,
    input wire pready,
    input wire pslverr
);

  localparam MAX_WAIT = 4;
  localparam GIVE_UP = 64;

  int errors;
  int accesses;
  bit busy;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    errors = 0;
    accesses = 0;
    busy = 0;
  end

  // One access, started on the next rising edge
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    while (busy) @(posedge clk);
    busy = 1'b1;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? wdata : 32'h0;
    pstrb <= write ? strb : 4'h0;
    pprot <= 3'b000;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    @(posedge clk);
    while (pready !== 1'b1 && waits < GIVE_UP) begin
      waits++;
      @(posedge clk);
    end
    rdata = prdata;
    err   = (pslverr === 1'b1);
    if (pready !== 1'b1) begin
      errors++;
      err = 1'b1;
      $display("ERROR: apb: no PREADY at 0x%04h after %0d cycles", addr, GIVE_UP);
    end else if (waits > MAX_WAIT) begin
      errors++;
      $display("ERROR: apb: %0d wait states at 0x%04h, at most %0d allowed", waits, addr, MAX_WAIT);
    end
    psel <= 1'b0;
    penable <= 1'b0;
    accesses++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    access (1'b1, addr, data, 4'hf, unused, err);
  endtask

  task automatic write_strb(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output bit err);
    logic [31:0] unused;
    access (1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit err);
    access (1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  // Reset drops an access in progress
  always @(negedge rst_n) begin
    psel <= 1'b0;
    penable <= 1'b0;
  end

endmodule
