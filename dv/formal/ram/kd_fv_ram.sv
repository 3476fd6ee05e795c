// Formal harness for the RAM wrapper's banks and write buffers at a small size
module kd_fv_ram #(
    parameter BUFFER = 1
) (
    input wire       clk,
    input wire       rst_n,
    input wire       wr_en,
    input wire [2:0] wr_addr,
    input wire [2:0] wr_data,
    input wire       rd_en,
    input wire [2:0] rd_addr
);

  localparam DEPTH = 8;
  localparam WIDTH = 3;
  localparam ADDR_W = 3;

  wire [WIDTH-1:0] rd_data;
  wire             overflow;

  // eight words in two banks of four, with the bank threshold lowered
  kd_ram_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .ADDR_W    (ADDR_W),
      .BUFFER    (BUFFER),
      .FLOP_DEPTH(4),
      .MACRO     (0)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_en   (rd_en),
      .rd_addr (rd_addr),
      .rd_data (rd_data),
      .overflow(overflow)
  );

  // reset first, then free
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @* begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // followed address, free and constant
  wire [ADDR_W-1:0] watch;

  // reference: the writes waiting in each bank and the word that last landed at the followed address
  reg [1:0] waiting_q[0:1];
  reg lost_q;
  reg [WIDTH-1:0] word_q;
  reg known_q;
  reg check_q;
  reg [WIDTH-1:0] expected_q;
  reg read_q;
  reg read_seen_q;
  reg [WIDTH-1:0] rd_data_q;

  wire rd_bank0 = rd_en && !rd_addr[0];
  wire rd_bank1 = rd_en && rd_addr[0];
  wire wr_bank0 = wr_en && !wr_addr[0];
  wire wr_bank1 = wr_en && wr_addr[0];
  wire lost0 = wr_bank0 && rd_bank0 && waiting_q[0] == BUFFER;
  wire lost1 = wr_bank1 && rd_bank1 && waiting_q[1] == BUFFER;
  wire lost = lost0 || lost1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q[0] <= 2'd0;
      waiting_q[1] <= 2'd0;
      lost_q <= 1'b0;
      known_q <= 1'b0;
      check_q <= 1'b0;
      read_q <= 1'b0;
      read_seen_q <= 1'b0;
    end else begin
      waiting_q[0] <= waiting_q[0] + (wr_bank0 && !lost0) - (!rd_bank0 && (waiting_q[0] != 0 || wr_bank0));
      waiting_q[1] <= waiting_q[1] + (wr_bank1 && !lost1) - (!rd_bank1 && (waiting_q[1] != 0 || wr_bank1));
      lost_q <= lost;
      check_q <= rd_en && rd_addr == watch && known_q;
      read_q <= rd_en;
      read_seen_q <= read_seen_q || read_q;
      if (wr_en && !lost && wr_addr == watch) begin
        known_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    expected_q <= word_q;
    rd_data_q  <= rd_data;
    if (wr_en && !lost && wr_addr == watch) begin
      word_q <= wr_data;
    end
  end

  localparam BUFFER_W = $clog2(BUFFER + 1);

  wire [BUFFER_W-1:0] fill0 = u_dut.bank_fill[0+:BUFFER_W];
  wire [BUFFER_W-1:0] fill1 = u_dut.bank_fill[BUFFER_W+:BUFFER_W];

  always @(posedge clk) begin
    if (started_q && rst_n) begin
      a_no_silent_loss : assert (!lost_q || overflow);
      a_overflow_only_on_loss : assert (!overflow || lost_q);
      a_read_word : assert (!check_q || rd_data == expected_q);
      a_read_held : assert (!(read_seen_q && !read_q) || rd_data == rd_data_q);
      a_fill_limit : assert (fill0 <= BUFFER && fill1 <= BUFFER);
    end
    c_overflow : cover (started_q && rst_n && overflow);
    c_bypass : cover (started_q && rst_n && check_q && u_dut.g_banks.hit_r1);
  end

endmodule
