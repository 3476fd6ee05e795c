// Simulation of the SECDED proof with its concurrent assertions
module tb_fv_secded;

  localparam CODE16 = 22;
  localparam CODE64 = 72;
  localparam CODE70 = 78;

  logic        clk = 1'b0;
  logic [15:0] data16;
  logic [ 6:0] a16;
  logic [ 6:0] b16;
  logic [63:0] data64;
  logic [ 6:0] a64;
  logic [ 6:0] b64;
  logic [69:0] data70;
  logic [ 6:0] a70;
  logic [ 6:0] b70;
  int          cycles = 0;

  kd_fv_secded #(
      .DATA_W (16),
      .CHECK_W(6)
  ) u_fv16 (
      .data (data16),
      .pos_a(a16),
      .pos_b(b16)
  );

  kd_fv_secded #(
      .DATA_W (64),
      .CHECK_W(8)
  ) u_fv64 (
      .data (data64),
      .pos_a(a64),
      .pos_b(b64)
  );

  // the sideband width of the security delay buffers
  kd_fv_secded #(
      .DATA_W (70),
      .CHECK_W(8)
  ) u_fv70 (
      .data (data70),
      .pos_a(a70),
      .pos_b(b70)
  );

  always #1 clk = !clk;

  // every ordered pair of positions at both sizes, each with fresh random data
  initial begin
    int pair;
    pair   = 0;
    data16 = '0;
    data64 = '0;
    a16    = 7'd0;
    b16    = 7'd1;
    a64    = 7'd0;
    b64    = 7'd1;
    data70 = '0;
    a70    = 7'd0;
    b70    = 7'd1;
    for (int i = 0; i < CODE64; i++) begin
      for (int j = 0; j < CODE64; j++) begin
        if (i != j) begin
          @(negedge clk);
          data16 = 16'($urandom);
          data64 = {$urandom, $urandom};
          a16    = 7'(pair % CODE16);
          b16    = 7'((pair / CODE16) % CODE16);
          if (a16 == b16) begin
            b16 = 7'((b16 + 1) % CODE16);
          end
          a64 = 7'(i);
          b64 = 7'(j);
          pair++;
          cycles++;
        end
      end
    end
    for (int i = 0; i < CODE70; i++) begin
      for (int j = 0; j < CODE70; j++) begin
        if (i != j) begin
          @(negedge clk);
          data70 = {6'($urandom), $urandom, $urandom};
          a70 = 7'(i);
          b70 = 7'(j);
          cycles++;
        end
      end
    end
    @(negedge clk);
    if (cycles != CODE64 * (CODE64 - 1) + CODE70 * (CODE70 - 1)) begin
      $error("ran %0d cases", cycles);
    end
    $display("KD-PASS tb_fv_secded: %0d cases over the 16, 64 and 70-bit codes", cycles);
    $finish;
  end

endmodule
