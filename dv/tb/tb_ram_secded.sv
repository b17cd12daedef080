// RAM wrapper and SECDED unit test

// Random traffic into one wrapper, checked against an associative array
module tb_ram_unit #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter bit EXPECT_FLOPS = 1'b1,
    parameter OPS = 3000
) (
    input  wire clk,
    output bit  done,
    output int  errors
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam HOLD_CYCLES = 12;

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  wire [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[int];
  logic [WIDTH-1:0] expected;
  bit expected_valid;
  int reads_checked;
  int injections;
  bit hold_checked;

  sxb_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic int random_written_addr();
    int keys[$];
    foreach (model[key]) keys.push_back(key);
    if (keys.size() == 0) return -1;
    return keys[$urandom_range(keys.size()-1)];
  endfunction

  task automatic inject_random();
    int target;
    int bit_a;
    int bit_b;
    bit double;
    logic [WIDTH-1:0] mask;
    target = random_written_addr();
    if (target < 0) return;
    bit_a  = $urandom_range(WIDTH - 1);
    double = 1'($urandom_range(1));
    do bit_b = $urandom_range(WIDTH - 1); while (bit_b == bit_a);
    mask = '0;
    mask[bit_a] = 1'b1;
    if (double) mask[bit_b] = 1'b1;
    u_ram.u_inject.inject(target, bit_a, bit_b, double);
    model[target] = model[target] ^ mask;
    injections++;
  endtask

  // Checks rdata after each edge, against the last read
  always @(posedge clk) begin
    #1;
    if (expected_valid) begin
      if (rdata !== expected) begin
        errors++;
        $error("%m: %0dx%0d rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
  end

  initial begin
    int op;
    int target;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expected_valid = 1'b0;
    if (u_ram.u_inject.uses_flops() != EXPECT_FLOPS) begin
      errors++;
      $error("%m: %0dx%0d kept in %s", DEPTH, WIDTH,
             u_ram.u_inject.uses_flops() ? "flops" : "macros");
    end

    for (op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (op % 97 == 50) inject_random();
      en   = $urandom_range(3) != 0;
      we   = 1'($urandom_range(1));
      addr = ADDR_W'($urandom_range(DEPTH - 1));
      // Bias the addresses towards the first and last rows of tiles
      if ($urandom_range(3) == 0) addr = ADDR_W'(DEPTH - 1 - $urandom_range(3));
      wdata = random_word();
      @(posedge clk);
      if (en && we) begin
        model[int'(addr)] = wdata;
      end else if (en && !we) begin
        expected_valid = model.exists(int'(addr));
        if (expected_valid) begin
          expected = model[int'(addr)];
          reads_checked++;
        end
      end
    end

    // Held read data: one read, then writes over that word and idle cycles
    target = random_written_addr();
    if (target >= 0) begin
      @(negedge clk);
      en   = 1'b1;
      we   = 1'b0;
      addr = ADDR_W'(target);
      @(posedge clk);
      expected = model[target];
      expected_valid = 1'b1;
      for (int cycle = 0; cycle < HOLD_CYCLES; cycle++) begin
        @(negedge clk);
        en = (cycle % 3) != 2;
        we = 1'b1;
        addr = (cycle % 2 == 0) ? ADDR_W'(target) : ADDR_W'($urandom_range(DEPTH - 1));
        wdata = random_word();
        @(posedge clk);
        if (en) model[int'(addr)] = wdata;
      end
      hold_checked = 1'b1;
    end

    @(negedge clk);
    en = 1'b0;
    repeat (2) @(posedge clk);
    if (!hold_checked) begin
      errors++;
      $error("%m: held read data not checked");
    end
    if (reads_checked < OPS / 10) begin
      errors++;
      $error("%m: only %0d reads checked", reads_checked);
    end
    $display("ram %0dx%0d %s: %0d reads checked, %0d injections, %0d errors", DEPTH, WIDTH,
             EXPECT_FLOPS ? "flops" : "macros", reads_checked, injections, errors);
    done = 1'b1;
  end

endmodule

// Encode, flip and decode at one width
module tb_secded_unit #(
    parameter DATA_W = 64,
    parameter TRIALS = 400
) (
    output bit done,
    output int errors
);

  localparam CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;
  localparam CODE_W = DATA_W + CHECK_W;

  logic [DATA_W-1:0] data;
  wire [CHECK_W-1:0] check;
  logic [DATA_W-1:0] data_rx;
  logic [CHECK_W-1:0] check_rx;
  wire [DATA_W-1:0] data_fixed;
  wire err_single;
  wire err_double;

  sxb_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data),
      .check(check)
  );

  sxb_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data(data_rx),
      .check(check_rx),
      .data_fixed(data_fixed),
      .err_single(err_single),
      .err_double(err_double)
  );

  // Reference: place data at the non-power-of-two positions of a codeword
  // numbered from 1 and take the parity of each position bit.
  function automatic logic [CHECK_W-1:0] reference_check(input logic [DATA_W-1:0] value);
    logic [CHECK_W-1:0] result;
    int pos;
    int index;
    result = '0;
    pos = 0;
    index = 0;
    while (index < DATA_W) begin
      pos++;
      if ((pos & (pos - 1)) == 0) continue;
      for (int b = 0; b < CHECK_W - 1; b++) begin
        if (pos[b]) result[b] ^= value[index];
      end
      index++;
    end
    result[CHECK_W-1] = ^{value, result[CHECK_W-2:0]};
    return result;
  endfunction

  function automatic int needed_check_bits();
    int r;
    r = 1;
    while ((1 << r) < DATA_W + r + 1) r++;
    return r + 1;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W; i += 32) value = (value << 32) | DATA_W'($urandom());
    return value;
  endfunction

  task automatic expect_result(input string what, input bit single, input bit double,
                               input bit data_ok);
    #1;
    if (err_single !== single || err_double !== double || (data_ok && data_fixed !== data)) begin
      errors++;
      $error("%m: %s data %h single %b double %b fixed %h", what, data, err_single, err_double,
             data_fixed);
    end
  endtask

  task automatic send(input logic [CODE_W-1:0] flips);
    {check_rx, data_rx} = {check, data} ^ flips;
  endtask

  initial begin
    int a;
    int b;
    if (CHECK_W != needed_check_bits()) begin
      errors++;
      $error("%m: CHECK_W %0d, needed %0d", CHECK_W, needed_check_bits());
    end

    for (int trial = 0; trial < TRIALS; trial++) begin
      data = random_data();
      if (trial == 0) data = '0;
      if (trial == 1) data = '1;
      #1;
      if (check !== reference_check(data)) begin
        errors++;
        $error("%m: check %h, reference %h for data %h", check, reference_check(data), data);
      end

      send('0);
      expect_result("clean", 1'b0, 1'b0, 1'b1);

      // Every single flip on the first trials, random ones after
      if (trial < 4) begin
        for (a = 0; a < CODE_W; a++) begin
          send(CODE_W'(1) << a);
          expect_result("single", 1'b1, 1'b0, 1'b1);
        end
      end else begin
        a = $urandom_range(CODE_W - 1);
        send(CODE_W'(1) << a);
        expect_result("single", 1'b1, 1'b0, 1'b1);
      end

      a = $urandom_range(CODE_W - 1);
      do b = $urandom_range(CODE_W - 1); while (b == a);
      send((CODE_W'(1) << a) | (CODE_W'(1) << b));
      expect_result("double", 1'b0, 1'b1, 1'b0);
    end

    $display("secded %0d+%0d: %0d trials, %0d errors", DATA_W, CHECK_W, TRIALS, errors);
    done = 1'b1;
  end

endmodule

module tb_ram_secded;

  localparam RAM_UNITS = 14;
  localparam SECDED_UNITS = 8;
  localparam WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  bit [RAM_UNITS-1:0] ram_done;
  int ram_errors[RAM_UNITS];
  bit [SECDED_UNITS-1:0] secded_done;
  int secded_errors[SECDED_UNITS];

  // Flop cases
  tb_ram_unit #(
      .DEPTH(16),
      .WIDTH(144),
      .EXPECT_FLOPS(1'b1)
  ) u_ram0 (
      .clk(clk),
      .done(ram_done[0]),
      .errors(ram_errors[0])
  );
  tb_ram_unit #(
      .DEPTH(32),
      .WIDTH(128),
      .EXPECT_FLOPS(1'b1)
  ) u_ram1 (
      .clk(clk),
      .done(ram_done[1]),
      .errors(ram_errors[1])
  );
  tb_ram_unit #(
      .DEPTH(256),
      .WIDTH(13),
      .EXPECT_FLOPS(1'b1)
  ) u_ram2 (
      .clk(clk),
      .done(ram_done[2]),
      .errors(ram_errors[2])
  );

  // Macro cases
  tb_ram_unit #(
      .DEPTH(256),
      .WIDTH(288),
      .EXPECT_FLOPS(1'b0)
  ) u_ram3 (
      .clk(clk),
      .done(ram_done[3]),
      .errors(ram_errors[3])
  );
  tb_ram_unit #(
      .DEPTH(512),
      .WIDTH(288),
      .EXPECT_FLOPS(1'b0)
  ) u_ram4 (
      .clk(clk),
      .done(ram_done[4]),
      .errors(ram_errors[4])
  );
  tb_ram_unit #(
      .DEPTH(1024),
      .WIDTH(256),
      .EXPECT_FLOPS(1'b0)
  ) u_ram5 (
      .clk(clk),
      .done(ram_done[5]),
      .errors(ram_errors[5])
  );
  tb_ram_unit #(
      .DEPTH(512),
      .WIDTH(256),
      .EXPECT_FLOPS(1'b0)
  ) u_ram6 (
      .clk(clk),
      .done(ram_done[6]),
      .errors(ram_errors[6])
  );
  tb_ram_unit #(
      .DEPTH(64),
      .WIDTH(128),
      .EXPECT_FLOPS(1'b0)
  ) u_ram7 (
      .clk(clk),
      .done(ram_done[7]),
      .errors(ram_errors[7])
  );
  tb_ram_unit #(
      .DEPTH(128),
      .WIDTH(144),
      .EXPECT_FLOPS(1'b0)
  ) u_ram8 (
      .clk(clk),
      .done(ram_done[8]),
      .errors(ram_errors[8])
  );
  tb_ram_unit #(
      .DEPTH(2048),
      .WIDTH(576),
      .EXPECT_FLOPS(1'b0)
  ) u_ram9 (
      .clk(clk),
      .done(ram_done[9]),
      .errors(ram_errors[9])
  );
  tb_ram_unit #(
      .DEPTH(384),
      .WIDTH(100),
      .EXPECT_FLOPS(1'b0)
  ) u_ram10 (
      .clk(clk),
      .done(ram_done[10]),
      .errors(ram_errors[10])
  );
  tb_ram_unit #(
      .DEPTH(4096),
      .WIDTH(512),
      .EXPECT_FLOPS(1'b0)
  ) u_ram11 (
      .clk(clk),
      .done(ram_done[11]),
      .errors(ram_errors[11])
  );
  tb_ram_unit #(
      .DEPTH(768),
      .WIDTH(100),
      .EXPECT_FLOPS(1'b0)
  ) u_ram12 (
      .clk(clk),
      .done(ram_done[12]),
      .errors(ram_errors[12])
  );
  tb_ram_unit #(
      .DEPTH(32),
      .WIDTH(576),
      .EXPECT_FLOPS(1'b0)
  ) u_ram13 (
      .clk(clk),
      .done(ram_done[13]),
      .errors(ram_errors[13])
  );

  tb_secded_unit #(
      .DATA_W(8)
  ) u_secded0 (
      .done  (secded_done[0]),
      .errors(secded_errors[0])
  );
  tb_secded_unit #(
      .DATA_W(11)
  ) u_secded1 (
      .done  (secded_done[1]),
      .errors(secded_errors[1])
  );
  tb_secded_unit #(
      .DATA_W(13)
  ) u_secded2 (
      .done  (secded_done[2]),
      .errors(secded_errors[2])
  );
  tb_secded_unit #(
      .DATA_W(32)
  ) u_secded3 (
      .done  (secded_done[3]),
      .errors(secded_errors[3])
  );
  tb_secded_unit #(
      .DATA_W(57)
  ) u_secded4 (
      .done  (secded_done[4]),
      .errors(secded_errors[4])
  );
  tb_secded_unit #(
      .DATA_W(64)
  ) u_secded5 (
      .done  (secded_done[5]),
      .errors(secded_errors[5])
  );
  tb_secded_unit #(
      .DATA_W(128)
  ) u_secded6 (
      .done  (secded_done[6]),
      .errors(secded_errors[6])
  );
  tb_secded_unit #(
      .DATA_W(256)
  ) u_secded7 (
      .done  (secded_done[7]),
      .errors(secded_errors[7])
  );

  initial begin
    int total;
    fork
      begin
        wait (&ram_done && &secded_done);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $error("watchdog: %0d cycles, ram done %b, secded done %b", WATCHDOG_CYCLES, ram_done,
               secded_done);
        total = 1;
      end
    join_any
    disable fork;

    foreach (ram_errors[i]) total += ram_errors[i];
    foreach (secded_errors[i]) total += secded_errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", total);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
