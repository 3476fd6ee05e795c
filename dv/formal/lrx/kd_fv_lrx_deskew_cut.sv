// Deskew buffers for the reorder proof: every output is left undriven, so the proof takes the
// words read as free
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
  output wire [KD_LANE_W*LANES-1:0] data_s4;
  output wire [LANES-1:0] feed_s4;
  output wire [LANES-1:0] err_single_s4;
  output wire [LANES-1:0] err_double_s4;
  output wire [LANES-1:0] overflow_s3;

endmodule
