// kd_aes checks

module kd_aes_sva #(
    parameter LANES = 3,
    parameter LAT   = 16
) (
    clk,
    rst_n,
    zeroize,
    key_ld,
    key_ld_slot,
    busy,
    slot_ready,
    blk_valid,
    ks_valid,
    ks,
    hkey_valid,
    hkey_slot,
    hkey
);

  `include "kd_sec.vh"

  input logic clk;
  input logic rst_n;
  input logic zeroize;
  input logic key_ld;
  input logic key_ld_slot;
  input logic busy;
  input logic [KD_SLOTS-1:0] slot_ready;
  input logic [LANES-1:0] blk_valid;
  input logic [LANES-1:0] ks_valid;
  input logic [LANES*KD_BLK_W-1:0] ks;
  input logic hkey_valid;
  input logic hkey_slot;
  input logic [KD_BLK_W-1:0] hkey;

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  // keystream only for a block that entered LAT cycles before
  logic [LANES-1:0] entered[LAT];
  always_ff @(posedge clk) begin
    entered[0] <= blk_valid;
    for (int stage = 1; stage < LAT; stage++) entered[stage] <= entered[stage-1];
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      a_ks_from_block :
      assert property (@(posedge clk) disable iff (in_reset) ks_valid[lane] |-> entered[LAT-1][lane]);

      a_ks_zero_when_idle :
      assert property (@(posedge clk) disable iff (in_reset)
        !ks_valid[lane] |-> ks[lane*128+:128] == '0);
    end
  endgenerate

  // nothing leaves after a zeroize, and every slot is empty
  a_zeroize_drops_flight :
  assert property (@(posedge clk) disable iff (in_reset)
    zeroize |=> (ks_valid == '0 && !hkey_valid) [* LAT]);

  a_zeroize_clears_slots :
  assert property (@(posedge clk) disable iff (in_reset) zeroize |=> slot_ready == '0);

  // a load empties its slot at once and keeps the engine busy
  a_load_clears_slot :
  assert property (@(posedge clk) disable iff (in_reset) key_ld && !zeroize |=> !slot_ready[$past(
      key_ld_slot
  )] && busy);

  // The hash key leaves while its slot is still not ready, and the slot turns ready in the next
  // cycle unless a load of it or a zeroize comes first.
  a_hkey_before_ready :
  assert property (@(posedge clk) disable iff (in_reset) hkey_valid |-> !slot_ready[hkey_slot]);

  a_hkey_marks_ready :
  assert property (@(posedge clk) disable iff (in_reset)
    hkey_valid && !zeroize && !(key_ld && key_ld_slot == hkey_slot) |=> slot_ready[$past(
      hkey_slot
  )]);

  // busy holds from a load until its hash key leaves, with no gap between the steps
  logic busy_q;
  logic zeroize_q;
  always_ff @(posedge clk) begin
    busy_q <= busy;
    zeroize_q <= zeroize;
  end

  a_busy_until_hkey :
  assert property (@(posedge clk) disable iff (in_reset) busy_q && !busy |-> hkey_valid || zeroize_q);

  a_hkey_zero_when_idle :
  assert property (@(posedge clk) disable iff (in_reset) !hkey_valid |-> hkey == '0);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {ks_valid, hkey_valid, slot_ready, busy}
  ));

endmodule

bind kd_aes kd_aes_sva #(
    .LANES(KD_AES_LANES),
    .LAT  (KD_AES_DEPTH)
) u_kd_aes_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .zeroize    (zeroize),
    .key_ld     (key_ld),
    .key_ld_slot(key_ld_slot),
    .busy       (busy),
    .slot_ready (slot_ready),
    .blk_valid  (blk_valid),
    .ks_valid   (ks_valid),
    .ks         (ks),
    .hkey_valid (hkey_valid),
    .hkey_slot  (hkey_slot),
    .hkey       (hkey)
);
