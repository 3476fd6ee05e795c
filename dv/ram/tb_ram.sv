// RAM wrapper, behavioural array against macro tiles, checked against a testbench memory
module tb_ram_shape #(
    parameter DEPTH = 128,
    parameter WIDTH = 22,
    parameter ADDR_W = 7,
    parameter string NAME = "ram"
) (
    input  logic clk,
    input  logic fill,
    input  int   step,
    output int   errors,
    output int   reads
);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] array_rd_data;
  logic [ WIDTH-1:0] macro_rd_data;

  kd_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W),
      .MACRO (0)
  ) u_array (
      .clk     (clk),
      .rst_n   (1'b1),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data (array_rd_data),
      .overflow()
  );

  kd_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W),
      .MACRO (1)
  ) u_macro (
      .clk     (clk),
      .rst_n   (1'b1),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data (macro_rd_data),
      .overflow()
  );

  // reference memory and expected read word
  logic [WIDTH-1:0] model          [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | $urandom();
    end
    return word;
  endfunction

  // stimulus, set up after each rising edge
  always @(posedge clk) begin
    #1;
    if (fill) begin
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(step % DEPTH);
      wr_data = random_word();
      rd_en   = 1'b0;
      rd_addr = '0;
    end else begin
      wr_en   = ($urandom_range(99) < 70);
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      rd_en   = ($urandom_range(99) < 70);
      rd_addr = ADDR_W'($urandom_range(DEPTH - 1));

      // same address on both ports now and then
      if ($urandom_range(99) < 15) begin
        rd_addr = wr_addr;
      end
    end
  end

  initial begin
    errors = 0;
    reads = 0;
    expected_known = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
  end

  // Compare just before the next edge, so both variants and the model have settled.
  always @(negedge clk) begin
    if (expected_known) begin
      if (array_rd_data !== expected) begin
        errors++;
        $error("%s array: read %h expected %h", NAME, array_rd_data, expected);
      end
      if (macro_rd_data !== expected) begin
        errors++;
        $error("%s macro: read %h expected %h", NAME, macro_rd_data, expected);
      end
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      expected <= model[rd_addr];
      expected_known <= 1'b1;
      reads++;
    end
    if (wr_en) begin
      model[wr_addr] <= wr_data;
    end
  end

endmodule

module tb_ram;

  localparam FILL_CYCLES = 256;
  localparam RUN_CYCLES = 20000;

  logic clk = 1'b0;
  logic fill = 1'b1;
  int step = 0;
  int errors[5];
  int reads[5];

  always #5 clk = ~clk;

  // deskew buffer, decoder row buffer, an exact tile width, a short array, security delay buffer
  tb_ram_shape #(
      .DEPTH (128),
      .WIDTH (23),
      .ADDR_W(7),
      .NAME  ("128x23")
  ) u_deskew (
      .clk   (clk),
      .fill  (fill),
      .step  (step),
      .errors(errors[0]),
      .reads (reads[0])
  );

  tb_ram_shape #(
      .DEPTH (256),
      .WIDTH (398),
      .ADDR_W(8),
      .NAME  ("256x398")
  ) u_row (
      .clk   (clk),
      .fill  (fill),
      .step  (step),
      .errors(errors[1]),
      .reads (reads[1])
  );

  tb_ram_shape #(
      .DEPTH (200),
      .WIDTH (128),
      .ADDR_W(8),
      .NAME  ("200x128")
  ) u_exact (
      .clk   (clk),
      .fill  (fill),
      .step  (step),
      .errors(errors[2]),
      .reads (reads[2])
  );

  tb_ram_shape #(
      .DEPTH (16),
      .WIDTH (9),
      .ADDR_W(4),
      .NAME  ("16x9")
  ) u_short (
      .clk   (clk),
      .fill  (fill),
      .step  (step),
      .errors(errors[3]),
      .reads (reads[3])
  );

  tb_ram_shape #(
      .DEPTH (16),
      .WIDTH (438),
      .ADDR_W(4),
      .NAME  ("16x438")
  ) u_sec (
      .clk   (clk),
      .fill  (fill),
      .step  (step),
      .errors(errors[4]),
      .reads (reads[4])
  );

  initial begin
    int total_errors;

    repeat (FILL_CYCLES) begin
      @(posedge clk);
      step++;
    end
    fill = 1'b0;
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);

    total_errors = 0;
    foreach (errors[index]) begin
      total_errors += errors[index];
      $display("shape %0d: %0d reads checked, %0d errors", index, reads[index], errors[index]);
      if (reads[index] < RUN_CYCLES / 2) begin
        $error("shape %0d: only %0d reads", index, reads[index]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("KD-PASS tb_ram");
    end
    $finish;
  end

endmodule
