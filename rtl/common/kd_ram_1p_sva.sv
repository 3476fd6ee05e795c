// Checks on the one-port RAM wrapper

module kd_ram_1p_sva #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic [ WIDTH-1:0] rd_data
);

  // disable iff reads the reset through this wire, so lint sees no synchronous use of it
  wire in_reset = !rst_n;

  // parameters
  if (DEPTH > (1 << ADDR_W)) begin : g_depth_check
    $error("kd_ram_1p: DEPTH %0d needs more than ADDR_W %0d bits", DEPTH, ADDR_W);
  end

  // reference of every word written since reset
  logic [WIDTH-1:0] shadow[DEPTH];
  bit known[DEPTH];
  bit check_r1;
  logic [WIDTH-1:0] expected_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '{default: 1'b0};
      check_r1 <= 1'b0;
    end else begin
      check_r1 <= en && !we && int'(addr) < DEPTH && known[addr];
      expected_r1 <= shadow[addr];
      if (en && we && int'(addr) < DEPTH) begin
        shadow[addr] <= wr_data;
        known[addr]  <= 1'b1;
      end
    end
  end

  // controls
  a_control_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      en
  ) && (!en || !$isunknown(
      {we, addr}
  )))
  else $error("unknown enable, write or address");

  a_address_range :
  assert property (@(posedge clk) disable iff (in_reset) en |-> int'(addr) < DEPTH)
  else $error("access to address %0d of %0d words", $sampled(addr), DEPTH);

  // read data
  a_read_word :
  assert property (@(posedge clk) disable iff (in_reset) check_r1 |-> rd_data === expected_r1)
  else $error("read %h, expected %h", $sampled(rd_data), $sampled(expected_r1));

endmodule

bind kd_ram_1p kd_ram_1p_sva #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_kd_ram_1p_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .en     (en),
    .we     (we),
    .addr   (addr),
    .wr_data(wr_data),
    .rd_data(rd_data)
);
