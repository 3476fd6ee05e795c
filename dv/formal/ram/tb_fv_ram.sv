// Simulation of the RAM wrapper proof with the wrapper's bound checker
module tb_fv_ram;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       wr_en = 1'b0;
  logic [2:0] wr_addr = '0;
  logic [2:0] wr_data = '0;
  logic       rd_en = 1'b0;
  logic [2:0] rd_addr = '0;
  wire  [2:0] rd_data_1;
  wire  [2:0] rd_data_2;
  wire        overflow_1;
  wire        overflow_2;
  int         density = 80;
  int         checks_1 = 0;
  int         checks_2 = 0;
  int         overflows_1 = 0;
  int         overflows_2 = 0;

  // the proof's size, with one and two buffer entries
  kd_ram_1r1w #(
      .DEPTH     (8),
      .WIDTH     (3),
      .ADDR_W    (3),
      .BUFFER    (1),
      .FLOP_DEPTH(4),
      .MACRO     (0)
  ) u_ram_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_en   (rd_en),
      .rd_addr (rd_addr),
      .rd_data (rd_data_1),
      .overflow(overflow_1)
  );

  kd_ram_1r1w #(
      .DEPTH     (8),
      .WIDTH     (3),
      .ADDR_W    (3),
      .BUFFER    (2),
      .FLOP_DEPTH(4),
      .MACRO     (0)
  ) u_ram_2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_en   (rd_en),
      .rd_addr (rd_addr),
      .rd_data (rd_data_2),
      .overflow(overflow_2)
  );

  always #1 clk = !clk;

  // reads the checkers compared, and overflow pulses
  always @(posedge clk) begin
    if (rst_n) begin
      checks_1 += int'(u_ram_1.u_kd_ram_1r1w_sva.check_r1);
      checks_2 += int'(u_ram_2.u_kd_ram_1r1w_sva.check_r1);
      overflows_1 += int'(overflow_1);
      overflows_2 += int'(overflow_2);
    end
  end

  // free traffic with resets now and then
  initial begin
    void'($value$plusargs("DENSITY=%d", density));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < 50000; cycle++) begin
      @(posedge clk);
      if ($urandom_range(999) == 0) begin
        rst_n <= 1'b0;
      end else begin
        rst_n <= 1'b1;
      end
      wr_en   <= $urandom_range(99) < density;
      wr_addr <= 3'($urandom);
      wr_data <= 3'($urandom);
      rd_en   <= $urandom_range(99) < density;
      rd_addr <= 3'($urandom);
    end
    @(posedge clk);
    wr_en <= 1'b0;
    rd_en <= 1'b0;
    repeat (4) @(posedge clk);

    $display("buffer 1: %0d reads checked, %0d overflows", checks_1, overflows_1);
    $display("buffer 2: %0d reads checked, %0d overflows", checks_2, overflows_2);
    if (checks_1 == 0 || checks_2 == 0 || overflows_1 == 0 || overflows_2 == 0) begin
      $error("the run checked no read or reached no overflow");
    end
    $display("KD-PASS tb_fv_ram");
    $finish;
  end

endmodule
