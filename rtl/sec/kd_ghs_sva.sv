// kd_ghs checks

module kd_ghs_sva #(
    parameter ACCS = 15,
    parameter LANES = 3,
    parameter TAG_W = 5,
    parameter AAD_BLOCKS = 11,
    parameter BLOCKS = 15232,
    parameter END_WIDX = 401,
    parameter MERGE_DONE = 9,
    parameter INDEX_W = 14,
    // the gap that the unit's proof covers
    parameter START_GAP = 7,
    parameter LOOP = 5,
    // one table of the other slot, two cycles to pick, then its own table
    parameter TABLE_BOUND = 1570
) (
    clk,
    rst_n,
    zeroize,
    hkey_valid,
    hkey_slot,
    slot_ready,
    in_valid,
    in_widx,
    in_start,
    in_end,
    ghs_open,
    aad_valid,
    ghs_valid_s1,
    ghs_count_s1,
    ghs_merge_load,
    ghs_end_s2,
    next_index,
    ghs_merge_step,
    ghs_merge_slot,
    ghs_mul_valid,
    ghs_mul_tag,
    hash_valid
);

  `include "kd_frame.vh"
  `include "kd_sec.vh"

  input logic clk;
  input logic rst_n;
  input logic zeroize;
  input logic hkey_valid;
  input logic hkey_slot;
  input logic [KD_SLOTS-1:0] slot_ready;
  input logic in_valid;
  input logic [KD_WIDX_W-1:0] in_widx;
  input logic in_start;
  input logic in_end;
  input logic ghs_open;
  input logic aad_valid;
  input logic ghs_valid_s1;
  input logic [1:0] ghs_count_s1;
  input logic ghs_merge_load;
  input logic ghs_end_s2;
  input logic [INDEX_W-1:0] next_index;
  input logic [3:0] ghs_merge_step;
  input logic ghs_merge_slot;
  input logic [LANES-1:0] ghs_mul_valid;
  input logic [LANES*TAG_W-1:0] ghs_mul_tag;
  input logic hash_valid;

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  // SMF framing from the caller
  a_start_at_word0 :
  assert property (@(posedge clk) disable iff (in_reset) in_start |-> in_valid && in_widx == 9'd0);

  a_end_at_last_payload :
  assert property (@(posedge clk) disable iff (in_reset) in_end |-> in_valid && in_widx == END_WIDX);

  // a start waits until the merge of the last SMF is clear of stage 2
  a_start_gap :
  assert property (@(posedge clk) disable iff (in_reset)
    in_valid && in_end |=> !(in_valid && in_start) [* START_GAP - 1]);

  // AAD blocks of an SMF, counted up to and with the end word
  int aad_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aad_count <= 0;
    end else if (in_valid && in_start) begin
      aad_count <= aad_valid ? 1 : 0;
    end else if (aad_valid && ghs_open) begin
      aad_count <= aad_count + 1;
    end
  end

  a_aad_complete_at_end :
  assert property (@(posedge clk) disable iff (in_reset || zeroize)
    in_valid && in_end && ghs_open |-> aad_count + (aad_valid ? 1 : 0) == AAD_BLOCKS);

  // every SMF brings exactly its payload blocks
  a_block_count :
  assert property (@(posedge clk) disable iff (in_reset) ghs_end_s2 |=> next_index == BLOCKS);

  // the merge displaces only words without payload
  a_merge_displaces_no_block :
  assert property (@(posedge clk) disable iff (in_reset) ghs_merge_load |-> !ghs_valid_s1 || ghs_count_s1 == 0);

  // no accumulator is issued again before its product is back
  genvar acc;
  genvar lane;
  generate
    for (acc = 0; acc < ACCS; acc = acc + 1) begin : g_acc
      logic [LANES-1:0] hit;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign hit[lane] = ghs_mul_valid[lane] &&
            ghs_mul_tag[lane*TAG_W+:TAG_W] == {1'b1, acc[TAG_W-2:0]};
      end

      a_acc_loop_closed :
      assert property (@(posedge clk) disable iff (in_reset) |hit |=> !(|hit) [* LOOP - 1]);
    end
  endgenerate

  // the hash follows the last word unless a zeroize or a reload of its slot cancels it
  a_hash_in_time :
  assert property (@(posedge clk) disable iff (in_reset)
    ghs_end_s2 ##1 (!zeroize && !(hkey_valid && hkey_slot == ghs_merge_slot)) [* MERGE_DONE] |=>
    hash_valid);

  // a slot's table is ready within TABLE_BOUND cycles of its hash key, whatever the other slot does
  logic [KD_SLOTS-1:0] table_waiting;
  logic [11:0] table_wait[KD_SLOTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_waiting <= '0;
      for (int slot = 0; slot < KD_SLOTS; slot++) table_wait[slot] <= '0;
    end else begin
      for (int slot = 0; slot < KD_SLOTS; slot++) begin
        if (zeroize) begin
          table_waiting[slot] <= 1'b0;
        end else if (hkey_valid && hkey_slot == 1'(slot)) begin
          table_waiting[slot] <= 1'b1;
          table_wait[slot] <= '0;
        end else if (table_waiting[slot]) begin
          table_waiting[slot] <= !slot_ready[slot];
          table_wait[slot] <= table_wait[slot] + 12'd1;
        end
      end
    end
  end

  generate
    for (genvar slot = 0; slot < KD_SLOTS; slot++) begin : g_table
      a_table_in_time :
      assert property (@(posedge clk) disable iff (in_reset) table_waiting[slot] |-> table_wait[slot] <= TABLE_BOUND);
    end
  endgenerate

  a_hash_only_from_merge :
  assert property (@(posedge clk) disable iff (in_reset) hash_valid |-> $past(
      ghs_merge_step
  ) == MERGE_DONE);

endmodule

bind kd_ghs kd_ghs_sva #(
    .ACCS      (KD_GHS_ACCS),
    .LANES     (KD_GHS_LANES),
    .TAG_W     (KD_GHS_ACC_W + 1),
    .AAD_BLOCKS(KD_AAD_BLOCKS),
    .BLOCKS    (KD_GHS_BLOCKS),
    .END_WIDX  (3 * KD_ROW_WORDS + KD_PAY_LAST_WORD),
    .MERGE_DONE(MERGE_DONE),
    .INDEX_W   (KD_GHS_INDEX_W),
    .LOOP      (KD_GHS_MUL_STAGES + 1)
) u_kd_ghs_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .zeroize       (zeroize),
    .hkey_valid    (hkey_valid),
    .hkey_slot     (hkey_slot),
    .slot_ready    (slot_ready),
    .in_valid      (in_valid),
    .in_widx       (in_widx),
    .in_start      (in_start),
    .in_end        (in_end),
    .ghs_open      (ghs_open),
    .aad_valid     (aad_valid),
    .ghs_valid_s1  (ghs_valid_s1),
    .ghs_count_s1  (ghs_count_s1),
    .ghs_merge_load(ghs_merge_load),
    .ghs_end_s2    (ghs_end_s2),
    .next_index    (ghs_next_index),
    .ghs_merge_step(ghs_merge_step),
    .ghs_merge_slot(ghs_merge_slot),
    .ghs_mul_valid (ghs_mul_valid),
    .ghs_mul_tag   ({ghs_mul_tag[2], ghs_mul_tag[1], ghs_mul_tag[0]}),
    .hash_valid    (hash_valid)
);
