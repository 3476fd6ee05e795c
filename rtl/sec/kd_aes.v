// AES-256 keystream for one direction, with two key slots and three counter pipelines.
// A key load expands the key into its slot, then runs E(K, 0) through a lane that
// the caller leaves idle to make the hash key, and only then marks the slot ready.
// Blocks of a slot that is not ready, or that meet a zeroize or a reload of their
// slot in flight, leave with ks_valid low and zero data.
module kd_aes (
    clk,
    rst_n,
    zeroize,
    key_ld,
    key_ld_slot,
    key_ld_key,
    busy,
    slot_ready,
    blk_valid,
    blk_ctr,
    blk_slot,
    ks_valid,
    ks,
    hkey_valid,
    hkey_slot,
    hkey
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_sec.vh"
  `include "kd_aes.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire zeroize;
  input wire key_ld;
  input wire key_ld_slot;
  input wire [KD_KEY_W-1:0] key_ld_key;
  output wire busy;
  output reg [KD_SLOTS-1:0] slot_ready;
  input wire [KD_AES_LANES-1:0] blk_valid;
  input wire [KD_AES_LANES*KD_BLK_W-1:0] blk_ctr;
  input wire [KD_AES_LANES-1:0] blk_slot;
  output reg [KD_AES_LANES-1:0] ks_valid;
  output reg [KD_AES_LANES*KD_BLK_W-1:0] ks;
  output reg hkey_valid;
  output reg hkey_slot;
  output reg [KD_BLK_W-1:0] hkey;

  localparam KEYS_W = KD_SLOTS * KD_AES_RKEYS * KD_BLK_W;
  localparam KS_LANES_W = KD_AES_LANES * KD_BLK_W;

  wire    [      KEYS_W-1:0] aes_round_keys;
  wire                       aes_key_busy;
  wire                       aes_done_valid;
  wire                       aes_done_slot;

  reg     [    KD_SLOTS-1:0] aes_hash_pending;
  reg     [    KD_SLOTS-1:0] aes_hash_flight;
  reg     [KD_AES_LANES-1:0] aes_inject;
  wire                       aes_inject_slot = !aes_hash_pending[0];
  wire                       aes_inject_any = |aes_inject;

  wire    [KD_AES_LANES-1:0] aes_out_valid;
  wire    [KD_AES_LANES-1:0] aes_out_hash;
  wire    [KD_AES_LANES-1:0] aes_out_slot;
  wire    [  KS_LANES_W-1:0] aes_out_block;

  integer                    lane;

  assign busy = aes_key_busy || aes_done_valid || (|aes_hash_pending) || (|aes_hash_flight);

  kd_aes_keys u_keys (
      .clk        (clk),
      .rst_n      (rst_n),
      .zeroize    (zeroize),
      .key_ld     (key_ld),
      .key_ld_slot(key_ld_slot),
      .key_ld_key (key_ld_key),
      .busy       (aes_key_busy),
      .done_valid (aes_done_valid),
      .done_slot  (aes_done_slot),
      .round_keys (aes_round_keys)
  );

  // hash key block goes into the highest idle lane
  always @(*) begin
    aes_inject = {KD_AES_LANES{1'b0}};
    if (|aes_hash_pending) begin
      if (!blk_valid[2]) begin
        aes_inject[2] = 1'b1;
      end else if (!blk_valid[1]) begin
        aes_inject[1] = 1'b1;
      end else if (!blk_valid[0]) begin
        aes_inject[0] = 1'b1;
      end
    end
  end

  // lanes
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < KD_AES_LANES; lane_index = lane_index + 1) begin : g_lane
      wire lane_ready = slot_ready[blk_slot[lane_index]];
      wire lane_hash = aes_inject[lane_index];
      wire lane_slot = lane_hash ? aes_inject_slot : blk_slot[lane_index];
      wire [KD_BLK_W-1:0] lane_block = lane_hash ? {KD_BLK_W{1'b0}} :
          blk_ctr[lane_index*KD_BLK_W+:KD_BLK_W];

      kd_aes_lane u_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (zeroize),
          .kill      (key_ld),
          .kill_slot (key_ld_slot),
          .round_keys(aes_round_keys),
          .in_valid  (blk_valid[lane_index] && lane_ready),
          .in_hash   (lane_hash),
          .in_slot   (lane_slot),
          .in_block  (lane_block),
          .out_valid (aes_out_valid[lane_index]),
          .out_hash  (aes_out_hash[lane_index]),
          .out_slot  (aes_out_slot[lane_index]),
          .out_block (aes_out_block[lane_index*KD_BLK_W+:KD_BLK_W])
      );
    end
  endgenerate

  // hash key bookkeeping and slot state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aes_hash_pending <= {KD_SLOTS{1'b0}};
      aes_hash_flight  <= {KD_SLOTS{1'b0}};
      slot_ready       <= {KD_SLOTS{1'b0}};
    end else if (zeroize) begin
      aes_hash_pending <= {KD_SLOTS{1'b0}};
      aes_hash_flight  <= {KD_SLOTS{1'b0}};
      slot_ready       <= {KD_SLOTS{1'b0}};
    end else begin
      if (aes_inject_any) begin
        aes_hash_pending[aes_inject_slot] <= 1'b0;
        aes_hash_flight[aes_inject_slot]  <= 1'b1;
      end
      if (aes_done_valid) begin
        aes_hash_pending[aes_done_slot] <= 1'b1;
      end
      for (lane = 0; lane < KD_AES_LANES; lane = lane + 1) begin
        if (aes_out_hash[lane]) begin
          aes_hash_flight[aes_out_slot[lane]] <= 1'b0;
        end
      end
      // Ready a cycle after the hash key leaves, when the GHASH table has dropped its ready
      // for the old key, so that the AND of the two never shows a reloaded slot's old table.
      if (hkey_valid) slot_ready[hkey_slot] <= 1'b1;
      if (key_ld) begin
        aes_hash_pending[key_ld_slot] <= 1'b0;
        aes_hash_flight[key_ld_slot]  <= 1'b0;
        slot_ready[key_ld_slot]       <= 1'b0;
      end
    end
  end

  // keystream out, zero when not valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ks_valid <= {KD_AES_LANES{1'b0}};
    end else begin
      ks_valid <= zeroize ? {KD_AES_LANES{1'b0}} : aes_out_valid;
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < KD_AES_LANES; lane = lane + 1) begin
      ks[lane*KD_BLK_W+:KD_BLK_W] <= (aes_out_valid[lane] && !zeroize) ?
          aes_out_block[lane*KD_BLK_W+:KD_BLK_W] : {KD_BLK_W{1'b0}};
    end
  end

  // hash key out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hkey_valid <= 1'b0;
      hkey_slot  <= 1'b0;
      hkey       <= {KD_BLK_W{1'b0}};
    end else begin
      hkey_valid <= (|aes_out_hash) && !zeroize;
      hkey       <= {KD_BLK_W{1'b0}};
      for (lane = 0; lane < KD_AES_LANES; lane = lane + 1) begin
        if (aes_out_hash[lane] && !zeroize) begin
          hkey_slot <= aes_out_slot[lane];
          hkey      <= aes_out_block[lane*KD_BLK_W+:KD_BLK_W];
        end
      end
    end
  end

endmodule
