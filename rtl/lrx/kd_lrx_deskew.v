// Deskew buffers, one 128-word RAM with SECDED per physical lane. Each entry
// holds the lane word and its feed mark under one code.
module kd_lrx_deskew (
    clk,
    rst_n,
    valid_s1,
    waddr_s1,
    lane_write,
    lane_offset_addr,
    lane_data_s1,
    lane_feed_s1,
    inj_ecc_single,
    inj_ecc_double,
    read_s2,
    raddr_s2,
    data_s4,
    feed_s4,
    err_single_s4,
    err_double_s4,
    overflow_s3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_frame.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = KD_LANES;
  localparam ENTRY_W = KD_LANE_W + 1;
  localparam CHECK_W = 6;
  localparam CODE_W = ENTRY_W + CHECK_W;
  localparam ADDR_W = KD_DESKEW_ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire valid_s1;
  input wire [ADDR_W-1:0] waddr_s1;
  input wire [LANES-1:0] lane_write;
  input wire [ADDR_W*LANES-1:0] lane_offset_addr;
  input wire [KD_LANE_W*LANES-1:0] lane_data_s1;
  input wire [LANES-1:0] lane_feed_s1;
  input wire inj_ecc_single;
  input wire inj_ecc_double;
  input wire read_s2;
  input wire [ADDR_W-1:0] raddr_s2;
  output reg [KD_LANE_W*LANES-1:0] data_s4;
  output reg [LANES-1:0] feed_s4;
  output reg [LANES-1:0] err_single_s4;
  output reg [LANES-1:0] err_double_s4;
  output wire [LANES-1:0] overflow_s3;

  // error insertion into lane 0
  reg inj_single_pending;
  reg inj_double_pending;
  wire inj_take = valid_s1 && lane_write[0];
  wire [CODE_W-1:0] inj_mask = inj_double_pending ? {{(CODE_W - 2) {1'b0}}, 2'b11} :
      inj_single_pending ? {{(CODE_W - 1) {1'b0}}, 1'b1} : {CODE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_single_pending <= 1'b0;
      inj_double_pending <= 1'b0;
    end else begin
      inj_single_pending <= inj_ecc_single || (inj_single_pending && !inj_take);
      inj_double_pending <= inj_ecc_double || (inj_double_pending && !inj_take);
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ CODE_W-1:0] code_s1;
      reg                write_s2;
      reg  [ ADDR_W-1:0] waddr_s2;
      reg  [ CODE_W-1:0] wdata_s2;
      wire [ENTRY_W-1:0] entry_s3;
      wire               single_s3;
      wire               double_s3;
      wire [ CODE_W-1:0] rdata_s3;

      // encode and write
      kd_secded_enc #(
          .DATA_W (ENTRY_W),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data({lane_feed_s1[lane], lane_data_s1[KD_LANE_W*lane+:KD_LANE_W]}),
          .code(code_s1)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_s2 <= 1'b0;
        end else begin
          write_s2 <= valid_s1 && lane_write[lane];
        end
      end

      always @(posedge clk) begin
        waddr_s2 <= waddr_s1 + lane_offset_addr[ADDR_W*lane+:ADDR_W];
        if (lane == 0) begin
          wdata_s2 <= code_s1 ^ inj_mask;
        end else begin
          wdata_s2 <= code_s1;
        end
      end

      kd_ram_1r1w #(
          .DEPTH (KD_DESKEW_DEPTH),
          .WIDTH (CODE_W),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk     (clk),
          .rst_n   (rst_n),
          .wr_en   (write_s2),
          .wr_addr (waddr_s2),
          .wr_data (wdata_s2),
          .rd_en   (read_s2),
          .rd_addr (raddr_s2),
          .rd_data (rdata_s3),
          .overflow(overflow_s3[lane])
      );

      // read and correct
      kd_secded_dec #(
          .DATA_W (ENTRY_W),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .code      (rdata_s3),
          .data      (entry_s3),
          .err_single(single_s3),
          .err_double(double_s3)
      );

      always @(posedge clk) begin
        data_s4[KD_LANE_W*lane+:KD_LANE_W] <= entry_s3[KD_LANE_W-1:0];
        feed_s4[lane] <= entry_s3[KD_LANE_W];
        err_single_s4[lane] <= single_s3;
        err_double_s4[lane] <= double_s3;
      end
    end
  endgenerate

endmodule
