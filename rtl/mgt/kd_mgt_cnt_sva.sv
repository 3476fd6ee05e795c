// kd_mgt_cnt checks
module kd_mgt_cnt_sva #(
    parameter int BANK_W = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              dp_ready_c,
    input logic              bank_ready,
    input logic              wipe,
    input logic              take,
    input logic [BANK_W-1:0] bank_flat
);

  // disable iff reads the reset through this wire, so lint sees no synchronous use of it
  wire dp_reset = !rst_n;

  // A run may start every register from a random value, and a reset that starts low has no edge, so
  // the checks start on the edge after one that saw the reset asserted. disable iff reads its flag
  // after the edge's updates, so a flag set on the reset edge itself would arm that edge.
  bit  reset_seen;
  bit  armed;
  wire unarmed = !armed;

  initial begin
    reset_seen = 1'b0;
    armed = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    armed <= reset_seen;
  end

  // The bank is read from pclk with no handshake, so these hold through rst_n as well.
  a_bank_still :
  assert property (@(posedge clk) disable iff (unarmed) !wipe && !take |=> $stable(bank_flat))
  else $error("snapshot bank changed without a wipe or a take");

  a_wipe_refused :
  assert property (@(posedge clk) disable iff (unarmed) wipe |-> !dp_ready_c && !bank_ready)
  else $error("bank wiped while pclk could read it, or twice after one reset");

  a_wipe_clears :
  assert property (@(posedge clk) disable iff (unarmed) wipe |=> bank_flat == '0)
  else $error("bank not zero after a wipe");

  // ready flag
  a_ready_held :
  assert property (@(posedge clk) disable iff (dp_reset || unarmed) bank_ready |=> bank_ready)
  else $error("bank ready fell without a datapath reset");

  a_ready_sets :
  assert property (@(posedge clk) disable iff (dp_reset || unarmed) !dp_ready_c |=> ##1 bank_ready)
  else $error("bank ready not set two edges after DP_READY was seen low");

endmodule

bind kd_mgt_cnt kd_mgt_cnt_sva #(
    .BANK_W(KD_CNT_W * BANK_ROWS)
) u_kd_mgt_cnt_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .dp_ready_c(dp_ready_c),
    .bank_ready(bank_ready),
    .wipe      (wipe_q),
    .take      (take),
    .bank_flat (bank_flat)
);
