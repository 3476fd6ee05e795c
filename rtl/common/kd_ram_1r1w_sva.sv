// Checks on the RAM wrapper
module kd_ram_1r1w_sva #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 22,
    parameter int ADDR_W = 7,
    parameter int BUFFER = 1,
    parameter int FLOP_DEPTH = 32,
    parameter int COUNT_W = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 wr_en,
    input logic [   ADDR_W-1:0] wr_addr,
    input logic [    WIDTH-1:0] wr_data,
    input logic                 rd_en,
    input logic [   ADDR_W-1:0] rd_addr,
    input logic [    WIDTH-1:0] rd_data,
    input logic                 overflow,
    input logic [2*COUNT_W-1:0] bank_fill
);

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  localparam bit BANKED = DEPTH > FLOP_DEPTH;

  // parameters
  if (DEPTH > (1 << ADDR_W)) begin : g_depth_check
    $error("kd_ram_1r1w: DEPTH %0d needs more than ADDR_W %0d bits", DEPTH, ADDR_W);
  end
  if (BANKED && DEPTH % 2 != 0) begin : g_even_check
    $error("kd_ram_1r1w: DEPTH %0d must be even for the two banks", DEPTH);
  end
  if (BANKED && BUFFER < 1) begin : g_buffer_check
    $error("kd_ram_1r1w: BUFFER %0d, the banks need at least one entry", BUFFER);
  end
  if (BANKED && (1 << COUNT_W) <= BUFFER) begin : g_count_check
    $error("kd_ram_1r1w: COUNT_W %0d cannot count to BUFFER %0d", COUNT_W, BUFFER);
  end

  // Reference: every write lands unless it meets a read of its bank with
  // BUFFER writes of that bank still waiting. A bank not read in a cycle
  // takes its oldest waiting write.
  logic [WIDTH-1:0] shadow[DEPTH];
  bit known[DEPTH];
  int waiting[2];
  bit lost_r1;
  bit check_r1;
  bit read_r1;
  bit read_seen;
  logic [WIDTH-1:0] expected_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '{default: 1'b0};
      waiting <= '{default: 0};
      lost_r1 <= 1'b0;
      check_r1 <= 1'b0;
      read_r1 <= 1'b0;
      read_seen <= 1'b0;
    end else begin
      bit lost;

      read_r1 <= rd_en;
      read_seen <= read_seen || read_r1;
      check_r1 <= rd_en && 32'(rd_addr) < DEPTH && known[rd_addr];
      expected_r1 <= shadow[rd_addr];

      lost = 1'b0;
      if (BANKED) begin
        for (int bank = 0; bank < 2; bank++) begin
          bit rd_here;
          bit wr_here;
          rd_here = rd_en && rd_addr[0] == 1'(bank);
          wr_here = wr_en && wr_addr[0] == 1'(bank);
          if (wr_here && rd_here && waiting[bank] == BUFFER) begin
            lost = 1'b1;
          end
          waiting[bank] <= waiting[bank] + int'(wr_here && !lost) -
              int'(!rd_here && (waiting[bank] > 0 || wr_here));
        end
      end
      lost_r1 <= lost;

      if (wr_en && !lost) begin
        shadow[wr_addr] <= wr_data;
        known[wr_addr]  <= 1'b1;
      end
    end
  end

  // dropped writes and overflow
  a_no_silent_loss :
  assert property (@(posedge clk) disable iff (in_reset) lost_r1 |-> overflow)
  else $error("a write was dropped without overflow");

  a_overflow_only_on_loss :
  assert property (@(posedge clk) disable iff (in_reset) overflow |-> lost_r1)
  else $error("overflow without a dropped write");

  // read data
  a_read_word :
  assert property (@(posedge clk) disable iff (in_reset) check_r1 |-> rd_data === expected_r1)
  else $error("read %h, expected %h", $sampled(rd_data), $sampled(expected_r1));

  a_read_held :
  assert property (@(posedge clk) disable iff (in_reset) read_seen && !read_r1 |-> rd_data === $past(
      rd_data
  ))
  else $error("read data changed without a read");

  // buffer fill
  if (BANKED) begin : g_fill
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      a_fill_limit :
      assert property (@(posedge clk) disable iff (in_reset)
          int'(bank_fill[COUNT_W*bank+:COUNT_W]) <= BUFFER)
      else
        $error(
            "bank %0d holds %0d waiting writes", bank, $sampled(bank_fill[COUNT_W*bank+:COUNT_W])
        );

      a_fill_reference :
      assert property (@(posedge clk) disable iff (in_reset)
          int'(bank_fill[COUNT_W*bank+:COUNT_W]) == waiting[bank])
      else
        $error(
            "bank %0d holds %0d waiting writes, expected %0d",
            bank,
            $sampled(
                bank_fill[COUNT_W*bank+:COUNT_W]
            ),
            $sampled(
                waiting[bank]
            )
        );
    end
  end else begin : g_no_fill
    a_fill_empty :
    assert property (@(posedge clk) disable iff (in_reset) bank_fill == '0)
    else $error("the flop form reports waiting writes %0h", $sampled(bank_fill));
  end

endmodule

bind kd_ram_1r1w kd_ram_1r1w_sva #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .ADDR_W    (ADDR_W),
    .BUFFER    (BUFFER),
    .FLOP_DEPTH(FLOP_DEPTH),
    .COUNT_W   (COUNT_W)
) u_kd_ram_1r1w_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_en    (wr_en),
    .wr_addr  (wr_addr),
    .wr_data  (wr_data),
    .rd_en    (rd_en),
    .rd_addr  (rd_addr),
    .rd_data  (rd_data),
    .overflow (overflow),
    .bank_fill(bank_fill)
);
