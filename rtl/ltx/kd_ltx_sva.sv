// kd_ltx checks

module kd_ltx_sva (
    clk,
    rst_n,
    in_valid,
    in_widx,
    in_sof,
    llm,
    rot,
    primed,
    out_valid
);

  `include "kd_frame.vh"

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [KD_WIDX_W-1:0] in_widx;
  input logic in_sof;
  input logic [KD_LLM_W-1:0] llm;
  input logic [KD_LANE_ID_W-1:0] rot;
  input logic primed;
  input logic out_valid;

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire       in_reset = !rst_n;

  // grid from the scrambler
  reg  [2:0] slot_q;
  reg        slot_known_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_known_q <= 1'b0;
      slot_q       <= 3'd0;
    end else if (in_valid) begin
      slot_known_q <= 1'b1;
      slot_q       <= in_widx[2:0] + 3'd1;
    end
  end

  a_sof_at_word0 :
  assert property (@(posedge clk) disable iff (in_reset) in_valid && in_sof |-> in_widx == 9'd0);

  // the transmit grid may move only onto a frame start (its first alignment to the client)
  a_slot_in_order :
  assert property (@(posedge clk) disable iff (in_reset)
    in_valid && slot_known_q && !in_sof |-> in_widx[2:0] == slot_q);

  // frame counter
  a_llm_range :
  assert property (@(posedge clk) disable iff (in_reset) llm < 8'd240 && rot < 5'd20);

  a_rot_is_llm_mod_20 :
  assert property (@(posedge clk) disable iff (in_reset) llm % 8'd20 == {3'b000, rot});

  // no lane word before the first full group
  a_quiet_until_primed :
  assert property (@(posedge clk) disable iff (in_reset) !primed |=> !out_valid);

  a_valid_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(out_valid));

endmodule

bind kd_ltx_dist kd_ltx_sva u_kd_ltx_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_widx  (in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W]),
    .in_sof   (in_sb[KD_SB_SOF]),
    .llm      (dist_llm_q),
    .rot      (dist_rot_q),
    .primed   (dist_primed_q),
    .out_valid(dist_valid_s1)
);
