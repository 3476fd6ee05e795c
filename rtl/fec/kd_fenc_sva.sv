// kd_fenc checks

module kd_fenc_sva (
    clk,
    rst_n,
    in_valid,
    in_sb,
    out_valid,
    out_sb
);

  `include "kd_word.vh"

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [KD_SB_W-1:0] in_sb;
  input logic out_valid;
  input logic [KD_SB_W-1:0] out_sb;

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  // fixed three-cycle pipeline, sideband untouched
  a_valid_delay :
  assert property (@(posedge clk) disable iff (in_reset) ##3 out_valid == $past(in_valid, 3));

  a_sb_delay :
  assert property (@(posedge clk) disable iff (in_reset) ##3 out_valid |-> out_sb == $past(
      in_sb, 3
  ));

  a_valid_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(out_valid));

endmodule

bind kd_fenc kd_fenc_sva u_kd_fenc_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_sb    (in_sb),
    .out_valid(out_valid),
    .out_sb   (out_sb)
);
