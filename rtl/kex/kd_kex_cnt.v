// Channel counters and their snapshot bank. Every counter saturates at 32
// bits. An event counts at the end of its cycle, so a snapshot in the same
// cycle copies the count before it, and a snapshot with clear restarts the
// counter from that cycle's increment, so no event is lost across a clear.
module kd_kex_cnt (
    clk,
    rst_n,
    snap,
    snap_clear,
    inc,
    bank_sel,
    bank_rdata
);

  `include "kd_kex.vh"

  input wire clk;
  input wire rst_n;
  input wire snap;
  input wire snap_clear;
  input wire [KD_KEX_INC_W*KD_KEX_CNT_NUM-1:0] inc;
  input wire [3:0] bank_sel;
  output wire [KD_KEX_CNT_W-1:0] bank_rdata;

  localparam INC_W = KD_KEX_INC_W;
  localparam CNT_W = KD_KEX_CNT_W;

  wire                            take = snap || snap_clear;
  wire [CNT_W*KD_KEX_CNT_NUM-1:0] bank_flat;

  genvar idx;
  generate
    for (idx = 0; idx < KD_KEX_CNT_NUM; idx = idx + 1) begin : g_cnt
      reg  [CNT_W-1:0] count_q;
      reg  [CNT_W-1:0] bank_q;
      wire [INC_W-1:0] step = inc[INC_W*idx+:INC_W];
      wire [  CNT_W:0] sum = {1'b0, count_q} + {{(CNT_W + 1 - INC_W) {1'b0}}, step};
      wire [CNT_W-1:0] sum_sat = sum[CNT_W] ? {CNT_W{1'b1}} : sum[CNT_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {CNT_W{1'b0}};
          bank_q  <= {CNT_W{1'b0}};
        end else begin
          count_q <= snap_clear ? {{(CNT_W - INC_W) {1'b0}}, step} : sum_sat;
          if (take) begin
            bank_q <= count_q;
          end
        end
      end

      assign bank_flat[CNT_W*idx+:CNT_W] = bank_q;
    end
  endgenerate

  assign bank_rdata = bank_flat[CNT_W*bank_sel+:CNT_W];

endmodule
