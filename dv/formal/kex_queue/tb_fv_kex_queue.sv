// Simulation of the job queue proof with its concurrent assertions
module tb_fv_kex_queue;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       flush = 1'b0;
  logic       kill_rx = 1'b0;
  logic       push = 1'b0;
  logic [4:0] push_entry = '0;
  logic       pop = 1'b0;
  wire        head_valid;
  wire  [4:0] head_entry;
  wire        empty;
  wire        full;

  int         density = 60;
  int         starts = 0;
  int         drops = 0;
  int         fills = 0;

  kd_kex_queue u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .kill_rx   (kill_rx),
      .push      (push),
      .push_entry(push_entry),
      .pop       (pop),
      .head_valid(head_valid),
      .head_entry(head_entry),
      .empty     (empty),
      .full      (full)
  );

  always #1 clk = !clk;

  always @(posedge clk) begin
    if (rst_n) begin
      starts += int'(pop && head_valid);
      drops  += int'(kill_rx && u_dut.dead_any);
      fills  += int'(u_dut.count >= 8);
    end
  end

  // Requests as the slots make them: never into a full queue, and never a receive job in the cycle
  // of a receive install. The engine starts the head when it is idle.
  initial begin
    void'($value$plusargs("DENSITY=%d", density));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < 40000; cycle++) begin
      @(negedge clk);
      rst_n   = $urandom_range(4999) != 0;
      flush   = $urandom_range(999) == 0;
      kill_rx = $urandom_range(99) < 3;
      push_entry = {2'($urandom_range(2)), 1'b0, 2'($urandom)};
      push_entry[2] = push_entry[4:3] == 2'd1;
      if (push_entry[4:3] == 2'd2) push_entry[2:0] = 3'd0;
      push = !full && $urandom_range(99) < density && !(kill_rx && push_entry[2]);
      pop  = $urandom_range(99) >= density;
    end
    @(negedge clk);
    push = 1'b0;
    pop  = 1'b0;
    repeat (4) @(posedge clk);
    $display("%0d jobs started, %0d cycles with dropped entries, %0d cycles with 8 or more entries",
             starts, drops, fills);
    if (starts == 0 || drops == 0 || fills == 0) begin
      $error("traffic did not reach every case");
    end else begin
      $display("KD-PASS tb_fv_kex_queue");
    end
    $finish;
  end

endmodule
