// Checks on the security delay buffer
module kd_sec_dly_sva #(
    parameter int LAG = 17
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    in_sb,
    rd_valid,
    out_data,
    out_sb,
    out_single,
    out_double
);

  `include "kd_frame.vh"
  `include "kd_word.vh"

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [KD_WORD_W-1:0] in_data;
  input logic [KD_SB_W-1:0] in_sb;
  input logic rd_valid;
  input logic [KD_WORD_W-1:0] out_data;
  input logic [KD_SB_W-1:0] out_sb;
  input logic out_single;
  input logic out_double;

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  // the read stage sees a word only after every stage behind it has been filled since reset
  int  warm;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm <= 0;
    else if (warm < LAG) warm <= warm + 1;
  end

  // Inputs of the last LAG cycles, index k holding the one of k cycles back. We keep them in
  // registers of our own because lint counts a $past this deep as too costly.
  logic past_valid[1:LAG];
  logic [KD_WORD_W-1:0] past_data[1:LAG];
  logic [KD_SB_W-1:0] past_sb[1:LAG];

  always_ff @(posedge clk) begin
    past_valid[1] <= in_valid;
    past_data[1]  <= in_data;
    past_sb[1]    <= in_sb;
    for (int back = 2; back <= LAG; back++) begin
      past_valid[back] <= past_valid[back-1];
      past_data[back]  <= past_data[back-1];
      past_sb[back]    <= past_sb[back-1];
    end
  end

  // the read stage is fed by the owner's valid line of the same word
  assert property (@(posedge clk) disable iff (in_reset)
      warm >= LAG - 1 |-> rd_valid == past_valid[LAG-1])
  else $error("delay buffer read valid is not the write valid %0d cycles before", LAG - 1);

  // a word that left without an uncorrectable error is the word that entered
  assert property (@(posedge clk) disable iff (in_reset)
      warm >= LAG && past_valid[LAG] && !out_double
      |-> out_data == past_data[LAG] && out_sb == past_sb[LAG])
  else $error("delay buffer word changed without an uncorrectable error");

  // the position leaves as it entered, even when the sideband group is uncorrectable
  localparam int POS_W = KD_SB_MFAS_LSB + KD_SB_MFAS_W;
  assert property (@(posedge clk) disable iff (in_reset)
      warm >= LAG && past_valid[LAG]
      |-> out_sb[POS_W-1:0] == past_sb[LAG][POS_W-1:0]
      && out_sb[KD_SB_BREAK:KD_SB_INF] == past_sb[LAG][KD_SB_BREAK:KD_SB_INF])
  else $error("delay buffer word left at another position");

  // errors are reported only for valid words
  assert property (@(posedge clk) disable iff (in_reset)
      warm >= LAG && (out_single || out_double) |-> past_valid[LAG])
  else $error("delay buffer error reported on an empty slot");

endmodule

bind kd_sec_dly kd_sec_dly_sva #(
    .LAG(LAG)
) u_kd_sec_dly_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_data   (in_data),
    .in_sb     (in_sb),
    .rd_valid  (rd_valid),
    .out_data  (out_data),
    .out_sb    (out_sb),
    .out_single(out_single),
    .out_double(out_double)
);
