// RAM wrapper in both forms side by side, checked against a testbench memory
module tb_ram_pair #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 23,
    parameter int ADDR_W = 7,
    parameter int BUFFER = 1,
    parameter string NAME = "ram"
) (
    input logic clk
);

  localparam bit BANKED = DEPTH > 32;
  localparam int COUNT_W = $clog2(BUFFER + 1);

  logic              rst_n = 1'b0;
  logic              wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [ WIDTH-1:0] wr_data = '0;
  logic              rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [ WIDTH-1:0] array_rd_data;
  logic [ WIDTH-1:0] macro_rd_data;
  logic              array_overflow;
  logic              macro_overflow;

  kd_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W),
      .BUFFER(BUFFER),
      .MACRO (0)
  ) u_array (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_en   (rd_en),
      .rd_addr (rd_addr),
      .rd_data (array_rd_data),
      .overflow(array_overflow)
  );

  kd_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W),
      .BUFFER(BUFFER),
      .MACRO (1)
  ) u_macro (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_en   (rd_en),
      .rd_addr (rd_addr),
      .rd_data (macro_rd_data),
      .overflow(macro_overflow)
  );

  // results of the current case
  int checks = 0;
  int errors = 0;
  int overflows = 0;
  int cycle = 0;
  int last_overflow_cycle = -1;

  // testbench memory and its own count of waiting writes per bank
  logic [WIDTH-1:0] memory[DEPTH];
  bit known[DEPTH];
  int waiting[2];
  bit expect_read = 0;
  logic [WIDTH-1:0] expected;
  bit expect_loss = 0;
  bit read_r1 = 0;
  bit held_known = 0;
  logic [WIDTH-1:0] held;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | $urandom();
    end
    return word;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("%s: %s", NAME, text);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known = '{default: 0};
      waiting = '{default: 0};
      expect_read = 0;
      expect_loss = 0;
      read_r1 = 0;
      held_known = 0;
    end else begin
      bit lost;
      cycle++;

      // both forms agree on every cycle
      if (array_rd_data !== macro_rd_data || array_overflow !== macro_overflow) begin
        fail($sformatf(
             "forms differ: read %h and %h, overflow %b and %b",
             array_rd_data,
             macro_rd_data,
             array_overflow,
             macro_overflow
             ));
      end

      // the read and the write of the last cycle
      if (expect_read) begin
        checks++;
        if (array_rd_data !== expected) begin
          fail($sformatf("read %h, expected %h", array_rd_data, expected));
        end
      end
      // read data holds until the next read
      if (read_r1) begin
        held = array_rd_data;
        held_known = 1;
      end else if (held_known) begin
        checks++;
        if (array_rd_data !== held) begin
          fail($sformatf("read data %h did not hold %h", array_rd_data, held));
        end
      end
      if (expect_loss) begin
        checks++;
      end
      if (array_overflow !== expect_loss) begin
        fail($sformatf("overflow %b, expected %b", array_overflow, expect_loss));
      end
      if (array_overflow === 1'b1) begin
        overflows++;
        last_overflow_cycle = cycle;
      end

      // this cycle
      read_r1 = rd_en;
      expect_read = rd_en && known[rd_addr];
      expected = memory[rd_addr];
      lost = 0;
      if (BANKED) begin
        for (int bank = 0; bank < 2; bank++) begin
          bit rd_here;
          bit wr_here;
          bit dropped;
          rd_here = rd_en && rd_addr[0] == bank;
          wr_here = wr_en && wr_addr[0] == bank;
          dropped = wr_here && rd_here && waiting[bank] == BUFFER;
          waiting[bank] += int'(wr_here && !dropped) -
              int'(!rd_here && (waiting[bank] > 0 || wr_here));
          lost |= dropped;
        end
      end
      expect_loss = lost;
      if (wr_en && !lost) begin
        memory[wr_addr] = wr_data;
        known[wr_addr]  = 1;
      end
    end
  end

  // stimulus
  task automatic start_case();
    checks = 0;
    errors = 0;
    overflows = 0;
  endtask

  task automatic access (bit write, int write_addr, bit read, int read_addr);
    wr_en   <= write;
    wr_addr <= ADDR_W'(write_addr);
    wr_data <= random_word();
    rd_en   <= read;
    rd_addr <= ADDR_W'(read_addr);
    @(posedge clk);
    #1;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) access (0, 0, 0, 0);
  endtask

  task automatic reset();
    wr_en <= 1'b0;
    rd_en <= 1'b0;
    #2 rst_n <= 1'b0;
    #3 rst_n <= 1'b1;
    @(posedge clk);
    #1;
  endtask

  // Reads and writes advance together on valid cycles with the write
  // distance words ahead. A slip moves the write address one word on
  // (skip, +1) or back (repeat, -1) at the given valid cycle.
  task automatic stream(int cycles, int distance, int idle_percent, int slip_at = -1, int slip = 0,
                        int slip2_at = -1, int slip2 = 0);
    int read_pos = $urandom_range(DEPTH - 1);
    int write_pos = read_pos + distance;
    int valid_cycles = 0;
    for (int step = 0; step < cycles; step++) begin
      if ($urandom_range(99) < idle_percent) begin
        access (0, 0, 0, 0);
      end else begin
        if (valid_cycles == slip_at) write_pos += slip;
        if (valid_cycles == slip2_at) write_pos += slip2;
        access (1, (write_pos + DEPTH) % DEPTH, 1, read_pos % DEPTH);
        read_pos++;
        write_pos++;
        valid_cycles++;
      end
    end
    idle(4);
  endtask

  task automatic random_traffic(int cycles, int percent);
    repeat (cycles) begin
      int write_addr = $urandom_range(DEPTH - 1);
      int read_addr = ($urandom_range(99) < 15) ? write_addr : $urandom_range(DEPTH - 1);
      access ($urandom_range(99) < percent, write_addr, $urandom_range(99) < percent, read_addr);
    end
    idle(4);
  endtask

  // waiting writes of both banks, from the wrapper, only to confirm that a case reached its state
  function automatic int waiting_now(int bank);
    return int'(u_array.bank_fill[COUNT_W*bank+:COUNT_W]);
  endfunction

  initial begin
    repeat (3) @(posedge clk);
    #1 rst_n <= 1'b1;
  end

endmodule

module tb_ram;

  logic clk = 1'b0;
  int   failures = 0;

  always #5 clk = ~clk;

  tb_ram_pair #(
      .DEPTH (128),
      .WIDTH (23),
      .ADDR_W(7),
      .NAME  ("lane 128x23")
  ) u_lane (
      .clk(clk)
  );

  tb_ram_pair #(
      .DEPTH (256),
      .WIDTH (398),
      .ADDR_W(8),
      .NAME  ("row 256x398")
  ) u_row (
      .clk(clk)
  );

  tb_ram_pair #(
      .DEPTH (1024),
      .WIDTH (40),
      .ADDR_W(10),
      .NAME  ("deep 1024x40")
  ) u_deep (
      .clk(clk)
  );

  tb_ram_pair #(
      .DEPTH (200),
      .WIDTH (64),
      .ADDR_W(8),
      .BUFFER(2),
      .NAME  ("buffer2 200x64")
  ) u_buffer2 (
      .clk(clk)
  );

  tb_ram_pair #(
      .DEPTH (16),
      .WIDTH (438),
      .ADDR_W(4),
      .NAME  ("flops 16x438")
  ) u_flops (
      .clk(clk)
  );

  tb_ram_pair #(
      .DEPTH (32),
      .WIDTH (9),
      .ADDR_W(5),
      .NAME  ("flops 32x9")
  ) u_flops32 (
      .clk(clk)
  );

  task automatic start_case();
    u_lane.start_case();
    u_row.start_case();
    u_deep.start_case();
    u_buffer2.start_case();
    u_flops.start_case();
    u_flops32.start_case();
  endtask

  // every case needs checks and no error
  task automatic end_case(string name, int extra_checks = 0, int extra_errors = 0);
    int checks = u_lane.checks + u_row.checks + u_deep.checks + u_buffer2.checks +
        u_flops.checks + u_flops32.checks + extra_checks;
    int errors = u_lane.errors + u_row.errors + u_deep.errors + u_buffer2.errors +
        u_flops.errors + u_flops32.errors + extra_errors;
    $display("case %s: %0d checks, %0d errors", name, checks, errors);
    if (checks == 0) begin
      $error("case %s made no checks", name);
      failures++;
    end
    failures += errors;
  endtask

  // a condition the case itself expects
  function automatic void expect_that(bit condition, string text, ref int checks, ref int errors);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", text);
    end
  endfunction

  initial begin
    int checks;
    int errors;
    repeat (5) @(posedge clk);
    #1;

    // fixed distance, even (same bank) and odd (other bank), with and without idle cycles
    start_case();
    fork
      begin
        u_lane.stream(3000, 2, 0);
        u_lane.stream(3000, 128, 0);
        u_lane.stream(3000, 6, 18);
      end
      begin
        u_row.stream(3000, 204, 0);
        u_row.stream(3000, 256, 18);
      end
      u_deep.stream(4000, 600, 0);
      u_buffer2.stream(3000, 50, 0);
      u_flops.stream(3000, 14, 0);
      u_flops32.stream(3000, 32, 0);
    join
    end_case("lockstep_even");

    start_case();
    fork
      begin
        u_lane.stream(3000, 1, 0);
        u_lane.stream(3000, 127, 0);
        u_lane.stream(3000, 5, 18);
      end
      begin
        u_row.stream(3000, 203, 0);
        u_row.stream(3000, 255, 18);
      end
      u_deep.stream(4000, 601, 0);
      u_buffer2.stream(3000, 51, 0);
      u_flops.stream(3000, 13, 0);
      u_flops32.stream(3000, 31, 0);
    join
    end_case("lockstep_odd");

    // one slip of either direction, from either parity and either bank phase, with no idle cycle
    for (int direction = 0; direction < 2; direction++) begin
      int slip = direction ? 1 : -1;
      start_case();
      checks = 0;
      errors = 0;
      for (int distance = 120; distance <= 121; distance++) begin
        for (int phase = 0; phase < 2; phase++) begin
          fork
            u_lane.stream(1200, distance, 0, 600 + phase, slip);
            u_row.stream(1200, distance, 0, 600 + phase, slip);
            u_deep.stream(1200, distance, 0, 600 + phase, slip);
            u_flops.stream(1200, distance % 16, 0, 600 + phase, slip);
          join
          expect_that(u_lane.overflows == 0 && u_row.overflows == 0 && u_deep.overflows == 0,
                      "overflow after one slip", checks, errors);
        end
      end
      end_case(slip > 0 ? "slip_skip" : "slip_repeat", checks, errors);
    end

    // long runs with no idle cycle, one slip in the middle
    start_case();
    checks = 0;
    errors = 0;
    fork
      u_lane.stream(20000, 3, 0, 10000, 1);
      u_row.stream(20000, 204, 0, 10000, -1);
    join
    expect_that(u_lane.overflows == 0 && u_row.overflows == 0, "overflow in a long run", checks,
                errors);
    end_case("long_no_idle", checks, errors);

    // A read that finds its word waiting: the write meets a read of its
    // bank, and the next cycle reads it back while the bank stays busy.
    start_case();
    checks = 0;
    errors = 0;
    u_lane.idle(2);
    u_lane.access(1, 40, 1, 42);
    expect_that(u_lane.waiting_now(0) == 1, "write to 40 is not waiting", checks, errors);
    u_lane.access(0, 0, 1, 40);
    u_lane.access(1, 41, 1, 43);
    u_lane.access(0, 0, 1, 41);
    u_lane.idle(2);
    u_lane.access(0, 0, 1, 40);
    u_lane.access(0, 0, 1, 41);
    u_lane.idle(2);
    end_case("read_hits_waiting", checks, errors);

    // a read and a write of one address in one cycle return the old word,
    // from the store and from the buffer
    start_case();
    checks = 0;
    errors = 0;
    u_lane.access(1, 10, 0, 0);
    u_lane.idle(2);
    u_lane.access(1, 10, 1, 10);
    u_lane.access(0, 0, 1, 10);
    u_lane.idle(2);
    u_buffer2.access(1, 20, 0, 0);
    u_buffer2.idle(2);
    u_buffer2.access(1, 20, 1, 22);
    u_buffer2.access(1, 20, 1, 20);
    expect_that(u_buffer2.waiting_now(0) == 2, "two writes to 20 are not waiting", checks, errors);
    u_buffer2.access(0, 0, 1, 20);
    u_buffer2.idle(3);
    u_buffer2.access(0, 0, 1, 20);
    u_flops.access(1, 3, 0, 0);
    u_flops.access(1, 3, 1, 3);
    u_flops.access(0, 0, 1, 3);
    u_flops.idle(2);
    end_case("same_address", checks, errors);

    // reset with a write waiting: it is lost and never lands later
    start_case();
    checks = 0;
    errors = 0;
    u_lane.access(1, 50, 1, 52);
    expect_that(u_lane.waiting_now(0) == 1, "write to 50 is not waiting", checks, errors);
    u_lane.reset();
    expect_that(u_lane.waiting_now(0) == 0, "buffer not empty after reset", checks, errors);
    u_lane.access(1, 50, 0, 0);
    u_lane.idle(3);
    u_lane.access(0, 0, 1, 50);
    u_lane.stream(500, 2, 0);
    end_case("reset_waiting", checks, errors);

    // Overflow: with one write of bank 0 waiting, a second write that
    // meets a read of bank 0 is dropped. The dropped word never lands and
    // the address keeps its previous word.
    start_case();
    checks = 0;
    errors = 0;
    u_lane.access(1, 70, 0, 0);
    u_lane.idle(2);
    u_lane.access(1, 60, 1, 62);
    u_lane.access(1, 70, 1, 64);
    expect_that(u_lane.overflows == 0, "overflow before the dropped write", checks, errors);
    u_lane.access(0, 0, 0, 0);
    expect_that(u_lane.overflows == 1 && u_lane.array_overflow === 1'b0,
                "overflow not one pulse in the cycle after the write", checks, errors);
    u_lane.access(0, 0, 1, 70);
    u_lane.access(0, 0, 1, 60);
    u_lane.idle(2);
    expect_that(u_lane.overflows == 1, "more than one overflow", checks, errors);
    end_case("overflow", checks, errors);

    // two slips with no idle cycle between may overflow, and the reference follows each drop
    start_case();
    fork
      u_lane.stream(1200, 20, 0, 600, 1, 603, 1);
      u_row.stream(1200, 20, 0, 600, -1, 601, 1);
    join
    $display("two slips: %0d and %0d overflows", u_lane.overflows, u_row.overflows);
    end_case("two_slips");

    // random traffic, overflow included, on every shape
    start_case();
    fork
      u_lane.random_traffic(20000, 70);
      u_row.random_traffic(20000, 70);
      u_deep.random_traffic(20000, 70);
      u_buffer2.random_traffic(20000, 70);
      u_flops.random_traffic(20000, 70);
      u_flops32.random_traffic(20000, 70);
    join
    end_case("random");

    // the flop form alone, random and lockstep
    start_case();
    fork
      u_flops.random_traffic(5000, 90);
      u_flops32.stream(5000, 1, 10);
    join
    end_case("flops");

    if (failures == 0) begin
      $display("KD-PASS tb_ram");
    end else begin
      $error("%0d failures", failures);
    end
    $finish;
  end

endmodule
