// GHASH of one security multiframe over its ciphertext words and AAD blocks.
// A gearbox cuts the payload bytes of each word into up to three 16-byte blocks,
// and block j of the SMF goes to accumulator j mod 15, which multiplies by H^15
// in one of three four-stage multipliers. The last 15 blocks take H^16..H^2
// instead, and after the last word the AAD blocks are weighted with precomputed
// powers, so the hash is the XOR of the accumulators, the AAD terms and L*H.
module kd_ghs (
    clk,
    rst_n,
    zeroize,
    hkey_valid,
    hkey_slot,
    hkey,
    slot_ready,
    in_valid,
    in_widx,
    in_data,
    in_start,
    in_end,
    in_abort,
    in_slot,
    aad_valid,
    aad_data,
    hash_valid,
    hash
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_frame.vh"
  `include "kd_sec.vh"
  `include "kd_aes.vh"
  /* verilator lint_on UNUSEDPARAM */

  // payload blocks of an SMF, smaller only in the formal proof
  parameter BLOCKS = KD_GHS_BLOCKS;

  input wire clk;
  input wire rst_n;
  input wire zeroize;
  input wire hkey_valid;
  input wire hkey_slot;
  input wire [KD_BLK_W-1:0] hkey;
  output wire [KD_SLOTS-1:0] slot_ready;
  input wire in_valid;
  input wire [KD_WIDX_W-1:0] in_widx;
  input wire [KD_WORD_W-1:0] in_data;
  input wire in_start;
  input wire in_end;
  input wire in_abort;
  input wire in_slot;
  input wire aad_valid;
  input wire [KD_BLK_W-1:0] aad_data;
  output reg hash_valid;
  output reg [KD_BLK_W-1:0] hash;

  localparam LANES = KD_GHS_LANES;
  localparam TAG_W = KD_GHS_ACC_W + 1;
  localparam SLOT_PWR_W = KD_GHS_PWRS * KD_BLK_W;
  localparam PWR_W = KD_SLOTS * SLOT_PWR_W;
  localparam HOLD_W = 64;
  localparam [KD_GHS_INDEX_W-1:0] TAIL_FIRST = BLOCKS - KD_GHS_ACCS;
  localparam [KD_GHS_POWER_W-1:0] POWER_MAIN = KD_GHS_ACCS - 1;
  localparam [KD_GHS_ACC_W-1:0] ACC_WRAP = KD_GHS_ACCS;
  localparam AAD_ISSUE_CYCLES = (KD_AAD_BLOCKS + LANES - 1) / LANES;

  // merge steps counted from the issue of the last word
  localparam [3:0] MERGE_AAD_LAST = AAD_ISSUE_CYCLES;
  localparam [3:0] MERGE_DONE = AAD_ISSUE_CYCLES + KD_GHS_MUL_STAGES + 1;

  wire [PWR_W-1:0] ghs_powers;

  // SMF state at the input
  reg ghs_open;
  reg ghs_good;
  reg ghs_slot;
  reg [3:0] ghs_aad_count;
  reg [KD_BLK_W-1:0] ghs_aad[0:KD_AAD_BLOCKS-1];
  wire ghs_begin = in_valid && in_start;
  wire ghs_good_now = ghs_begin ? slot_ready[in_slot] : ghs_good;
  wire ghs_slot_now = ghs_begin ? in_slot : ghs_slot;
  wire ghs_reload = hkey_valid && hkey_slot == ghs_slot_now;
  wire ghs_take = ghs_begin || (in_valid && ghs_open && !in_abort);
  wire ghs_kill = (in_abort && ghs_open) || zeroize;

  // input register
  reg ghs_valid_s0;
  reg [KD_WIDX_W-1:0] ghs_widx_s0;
  reg [KD_WORD_W-1:0] ghs_data_s0;
  reg ghs_start_s0;
  reg ghs_end_s0;
  reg ghs_slot_s0;

  // blocks cut from the word
  reg [HOLD_W-1:0] ghs_hold_s1;
  reg ghs_valid_s1;
  reg [1:0] ghs_count_s1;
  reg [KD_BLK_W-1:0] ghs_block_s1[0:LANES-1];
  reg ghs_start_s1;
  reg ghs_end_s1;
  reg ghs_slot_s1;

  // blocks with their accumulator and power
  reg [KD_GHS_INDEX_W-1:0] ghs_next_index;
  reg [KD_GHS_ACC_W-1:0] ghs_next_acc;
  reg [LANES-1:0] ghs_valid_s2;
  reg [KD_BLK_W-1:0] ghs_block_s2[0:LANES-1];
  reg [KD_GHS_ACC_W-1:0] ghs_acc_s2[0:LANES-1];
  reg [LANES-1:0] ghs_first_s2;
  reg [KD_GHS_POWER_W-1:0] ghs_power_s2[0:LANES-1];
  reg ghs_end_s2;
  reg ghs_slot_s2;
  reg ghs_aad_s2;

  // accumulators and merge
  reg [KD_BLK_W-1:0] ghs_acc[0:KD_GHS_ACCS-1];
  reg [3:0] ghs_merge_step;
  reg ghs_merge_slot;
  reg [KD_BLK_W-1:0] ghs_merge_aad;

  // multiplier ports
  reg [LANES-1:0] ghs_mul_valid;
  reg [TAG_W-1:0] ghs_mul_tag[0:LANES-1];
  reg [KD_BLK_W-1:0] ghs_mul_x[0:LANES-1];
  reg [KD_BLK_W-1:0] ghs_mul_y[0:LANES-1];
  wire [LANES-1:0] ghs_prod_valid;
  wire [TAG_W-1:0] ghs_prod_tag[0:LANES-1];
  wire [KD_BLK_W-1:0] ghs_product[0:LANES-1];

  // word position in its row, no modulo
  wire [KD_WIDX_W-1:0] ghs_row_base_s0;
  assign ghs_row_base_s0 = (ghs_widx_s0 >= 3 * KD_ROW_WORDS) ? 3 * KD_ROW_WORDS :
      (ghs_widx_s0 >= 2 * KD_ROW_WORDS) ? 2 * KD_ROW_WORDS :
      (ghs_widx_s0 >= KD_ROW_WORDS) ? KD_ROW_WORDS : 0;
  wire [KD_WIDX_W-1:0] ghs_row_word_s0 = ghs_widx_s0 - ghs_row_base_s0;
  wire ghs_row_first_s0 = ghs_row_word_s0 == KD_PAY_FIRST_WORD;
  wire ghs_row_last_s0 = ghs_row_word_s0 == KD_PAY_LAST_WORD;
  wire ghs_odd_s0 = ghs_row_word_s0[0] && ghs_row_word_s0 <= KD_PAY_LAST_WORD;
  wire ghs_even_s0 = !ghs_row_word_s0[0] && !ghs_row_first_s0 && ghs_row_word_s0 < KD_PAY_LAST_WORD;

  function automatic [KD_BLK_W-1:0] word_bytes;
    input [KD_WORD_W-1:0] word;
    input integer first_byte;
    begin
      word_bytes = word[KD_WORD_W-1-8*first_byte-:KD_BLK_W];
    end
  endfunction

  integer lane;
  integer out_lane;
  integer sum_lane;
  integer acc;
  integer sum_acc;
  integer index;
  integer aad_index;
  integer aad_read;
  integer acc_read;

  // power of H by table index, zero past the table
  function automatic [KD_BLK_W-1:0] power_of;
    input [SLOT_PWR_W-1:0] table_bits;
    input [KD_GHS_POWER_W-1:0] power_index;
    integer entry;
    begin
      power_of = {KD_BLK_W{1'b0}};
      for (entry = 0; entry < KD_GHS_PWRS; entry = entry + 1) begin
        if (power_index == entry[KD_GHS_POWER_W-1:0]) begin
          power_of = table_bits[entry*KD_BLK_W+:KD_BLK_W];
        end
      end
    end
  endfunction

  // the powers of the slot that stage 2 issues for, shared by the lanes
  wire [SLOT_PWR_W-1:0] ghs_slot_powers_s2 = ghs_powers[ghs_slot_s2*SLOT_PWR_W+:SLOT_PWR_W];
  wire [SLOT_PWR_W-1:0] ghs_merge_powers = ghs_powers[ghs_merge_slot*SLOT_PWR_W+:SLOT_PWR_W];

  kd_ghs_pow u_pow (
      .clk       (clk),
      .rst_n     (rst_n),
      .zeroize   (zeroize),
      .hkey_valid(hkey_valid),
      .hkey_slot (hkey_slot),
      .hkey      (hkey),
      .slot_ready(slot_ready),
      .powers    (ghs_powers)
  );

  // SMF open and closed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghs_open      <= 1'b0;
      ghs_good      <= 1'b0;
      ghs_slot      <= 1'b0;
      ghs_aad_count <= 4'd0;
    end else if (zeroize) begin
      ghs_open      <= 1'b0;
      ghs_good      <= 1'b0;
      ghs_aad_count <= 4'd0;
    end else begin
      if (ghs_take) begin
        ghs_open <= !in_end;
      end else if (ghs_kill) begin
        ghs_open <= 1'b0;
      end
      ghs_good <= ghs_good_now && !ghs_reload;
      ghs_slot <= ghs_slot_now;

      if (ghs_begin) begin
        ghs_aad_count <= {3'd0, aad_valid};
      end else if (aad_valid && ghs_open && ghs_aad_count < KD_AAD_BLOCKS) begin
        ghs_aad_count <= ghs_aad_count + 4'd1;
      end
    end
  end

  // AAD blocks in arrival order
  always @(posedge clk) begin
    for (aad_index = 0; aad_index < KD_AAD_BLOCKS; aad_index = aad_index + 1) begin
      if (aad_valid && (ghs_begin ? aad_index == 0 : aad_index[3:0] == ghs_aad_count)) begin
        ghs_aad[aad_index] <= aad_data;
      end
    end
  end

  // input register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghs_valid_s0 <= 1'b0;
    end else begin
      ghs_valid_s0 <= ghs_take && !zeroize;
    end
  end

  always @(posedge clk) begin
    ghs_widx_s0  <= in_widx;
    ghs_data_s0  <= in_data;
    ghs_start_s0 <= ghs_begin;
    ghs_end_s0   <= in_end && ghs_good_now && !ghs_reload;
    ghs_slot_s0  <= ghs_slot_now;
  end

  // gearbox, with an 8-byte remainder from each even word to the next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghs_valid_s1 <= 1'b0;
      ghs_count_s1 <= 2'd0;
    end else begin
      ghs_valid_s1 <= ghs_valid_s0 && !ghs_kill;
      if (ghs_row_first_s0) begin
        ghs_count_s1 <= 2'd1;
      end else if (ghs_odd_s0) begin
        ghs_count_s1 <= ghs_row_last_s0 ? 2'd2 : 2'd3;
      end else if (ghs_even_s0) begin
        ghs_count_s1 <= 2'd2;
      end else begin
        ghs_count_s1 <= 2'd0;
      end
    end
  end

  always @(posedge clk) begin
    ghs_start_s1 <= ghs_start_s0;
    ghs_end_s1   <= ghs_end_s0;
    ghs_slot_s1  <= ghs_slot_s0;
    if (ghs_odd_s0) begin
      ghs_block_s1[0] <= {ghs_hold_s1, ghs_data_s0[KD_WORD_W-1-:HOLD_W]};
      ghs_block_s1[1] <= word_bytes(ghs_data_s0, 8);
      ghs_block_s1[2] <= word_bytes(ghs_data_s0, 24);
    end else begin
      ghs_block_s1[0] <= word_bytes(ghs_data_s0, ghs_row_first_s0 ? 16 : 0);
      ghs_block_s1[1] <= word_bytes(ghs_data_s0, 16);
      ghs_block_s1[2] <= word_bytes(ghs_data_s0, 24);
    end
    if (ghs_valid_s0 && (ghs_row_first_s0 || ghs_even_s0)) begin
      ghs_hold_s1 <= ghs_data_s0[HOLD_W-1:0];
    end
  end

  // block index, accumulator and power of each lane
  reg [KD_GHS_INDEX_W-1:0] ghs_index_s1;
  reg [KD_GHS_ACC_W-1:0] ghs_acc_s1;
  reg [KD_GHS_INDEX_W-1:0] ghs_lane_index_s1[0:LANES-1];
  reg [KD_GHS_ACC_W-1:0] ghs_lane_acc_s1[0:LANES-1];
  reg [KD_GHS_INDEX_W-1:0] ghs_tail_power_s1[0:LANES-1];
  reg [KD_GHS_ACC_W:0] ghs_acc_sum_s1;
  wire [KD_GHS_ACC_W:0] ghs_acc_next_s1 = {1'b0, ghs_acc_s1} + {3'd0, ghs_count_s1};

  always @(*) begin
    ghs_index_s1 = ghs_start_s1 ? {KD_GHS_INDEX_W{1'b0}} : ghs_next_index;
    ghs_acc_s1   = ghs_start_s1 ? {KD_GHS_ACC_W{1'b0}} : ghs_next_acc;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      ghs_lane_index_s1[lane] = ghs_index_s1 + lane[KD_GHS_INDEX_W-1:0];
      ghs_acc_sum_s1 = {1'b0, ghs_acc_s1} + lane[KD_GHS_ACC_W:0];
      ghs_lane_acc_s1[lane] = (ghs_acc_sum_s1 >= KD_GHS_ACCS) ?
          ghs_acc_sum_s1[KD_GHS_ACC_W-1:0] - ACC_WRAP : ghs_acc_sum_s1[KD_GHS_ACC_W-1:0];
      ghs_tail_power_s1[lane] = BLOCKS[KD_GHS_INDEX_W-1:0] - ghs_lane_index_s1[lane];
    end
  end

  // The merge feeds its AAD blocks through the stage 2 registers, so the multiplier
  // inputs see no merge select. The words that it displaces carry no payload.
  wire ghs_merge_load = ghs_end_s2 || (ghs_merge_step != 4'd0 && ghs_merge_step < MERGE_AAD_LAST);
  reg [KD_BLK_W-1:0] ghs_merge_aad_block[0:LANES-1];
  reg [KD_GHS_POWER_W-1:0] ghs_merge_power[0:LANES-1];
  reg [LANES-1:0] ghs_merge_valid;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      index = (ghs_end_s2 ? 0 : {28'd0, ghs_merge_step} * LANES) + lane;
      ghs_merge_valid[lane] = index < KD_AAD_BLOCKS;
      ghs_merge_power[lane] = KD_GHS_SMALL[KD_GHS_POWER_W-1:0] + index[KD_GHS_POWER_W-1:0];
      ghs_merge_aad_block[lane] = {KD_BLK_W{1'b0}};
      for (aad_read = 0; aad_read < KD_AAD_BLOCKS; aad_read = aad_read + 1) begin
        if (index == aad_read) begin
          ghs_merge_aad_block[lane] = ghs_aad[aad_read];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghs_valid_s2   <= {LANES{1'b0}};
      ghs_end_s2     <= 1'b0;
      ghs_aad_s2     <= 1'b0;
      ghs_next_index <= {KD_GHS_INDEX_W{1'b0}};
      ghs_next_acc   <= {KD_GHS_ACC_W{1'b0}};
    end else begin
      for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin
        if (ghs_merge_load) begin
          ghs_valid_s2[out_lane] <= !zeroize && ghs_merge_valid[out_lane];
        end else begin
          ghs_valid_s2[out_lane] <= ghs_valid_s1 && !ghs_kill && out_lane < ghs_count_s1;
        end
      end
      ghs_end_s2 <= ghs_valid_s1 && !ghs_kill && ghs_end_s1;
      ghs_aad_s2 <= ghs_merge_load;
      if (ghs_valid_s1) begin
        ghs_next_index <= ghs_index_s1 + {{(KD_GHS_INDEX_W - 2) {1'b0}}, ghs_count_s1};
        ghs_next_acc <= (ghs_acc_next_s1 >= KD_GHS_ACCS) ?
            ghs_acc_next_s1[KD_GHS_ACC_W-1:0] - ACC_WRAP : ghs_acc_next_s1[KD_GHS_ACC_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    ghs_slot_s2 <= ghs_merge_load ? (ghs_end_s2 ? ghs_slot_s2 : ghs_merge_slot) : ghs_slot_s1;
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin
      if (ghs_merge_load) begin
        ghs_block_s2[out_lane] <= ghs_merge_aad_block[out_lane];
        ghs_acc_s2[out_lane]   <= {KD_GHS_ACC_W{1'b0}};
        ghs_first_s2[out_lane] <= 1'b1;
        ghs_power_s2[out_lane] <= ghs_merge_power[out_lane];
      end else begin
        ghs_block_s2[out_lane] <= ghs_block_s1[out_lane];
        ghs_acc_s2[out_lane] <= ghs_lane_acc_s1[out_lane];
        ghs_first_s2[out_lane] <= ghs_lane_index_s1[out_lane] < KD_GHS_ACCS;
        ghs_power_s2[out_lane]  <= (ghs_lane_index_s1[out_lane] >= TAIL_FIRST) ?
            ghs_tail_power_s1[out_lane][KD_GHS_POWER_W-1:0] : POWER_MAIN;
      end
    end
  end

  // issue
  reg [KD_BLK_W-1:0] ghs_acc_read;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      ghs_acc_read = {KD_BLK_W{1'b0}};
      for (acc_read = 0; acc_read < KD_GHS_ACCS; acc_read = acc_read + 1) begin
        if (ghs_acc_s2[lane] == acc_read[KD_GHS_ACC_W-1:0]) begin
          ghs_acc_read = ghs_acc[acc_read];
        end
      end
      ghs_mul_valid[lane] = ghs_valid_s2[lane];
      ghs_mul_tag[lane] = {!ghs_aad_s2, ghs_acc_s2[lane]};
      ghs_mul_x[lane] = ghs_block_s2[lane] ^ (ghs_first_s2[lane] ? {KD_BLK_W{1'b0}} : ghs_acc_read);
      ghs_mul_y[lane] = power_of(ghs_slot_powers_s2, ghs_power_s2[lane]);
    end
  end

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_mul
      kd_ghs_mul #(
          .TAG_W(TAG_W)
      ) u_mul (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush      (zeroize),
          .in_valid   (ghs_mul_valid[lane_index]),
          .in_tag     (ghs_mul_tag[lane_index]),
          .in_x       (ghs_mul_x[lane_index]),
          .in_y       (ghs_mul_y[lane_index]),
          .out_valid  (ghs_prod_valid[lane_index]),
          .out_tag    (ghs_prod_tag[lane_index]),
          .out_product(ghs_product[lane_index])
      );
    end
  endgenerate

  // accumulator write back
  always @(posedge clk) begin
    for (acc = 0; acc < KD_GHS_ACCS; acc = acc + 1) begin
      for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin
        if (ghs_prod_valid[out_lane] && ghs_prod_tag[out_lane] == {1'b1, acc[KD_GHS_ACC_W-1:0]}) begin
          ghs_acc[acc] <= ghs_product[out_lane];
        end
      end
    end
  end

  // AAD terms
  reg [KD_BLK_W-1:0] ghs_merge_aad_next;

  always @(*) begin
    ghs_merge_aad_next = ghs_merge_aad;
    for (sum_lane = 0; sum_lane < LANES; sum_lane = sum_lane + 1) begin
      if (ghs_prod_valid[sum_lane] && !ghs_prod_tag[sum_lane][KD_GHS_ACC_W]) begin
        ghs_merge_aad_next = ghs_merge_aad_next ^ ghs_product[sum_lane];
      end
    end
  end

  always @(posedge clk) begin
    ghs_merge_aad <= ghs_end_s2 ? {KD_BLK_W{1'b0}} : ghs_merge_aad_next;
  end

  // merge sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghs_merge_step <= 4'd0;
      ghs_merge_slot <= 1'b0;
    end else if (zeroize) begin
      ghs_merge_step <= 4'd0;
    end else if (ghs_end_s2) begin
      ghs_merge_step <= 4'd1;
      ghs_merge_slot <= ghs_slot_s2;
    end else if (ghs_merge_step == MERGE_DONE || (hkey_valid && hkey_slot == ghs_merge_slot)) begin
      ghs_merge_step <= 4'd0;
    end else if (ghs_merge_step != 4'd0) begin
      ghs_merge_step <= ghs_merge_step + 4'd1;
    end
  end

  // result
  reg [KD_BLK_W-1:0] ghs_merge_sum;

  always @(*) begin
    ghs_merge_sum = ghs_merge_aad ^
        power_of(ghs_merge_powers, KD_GHS_POWER_LEN[KD_GHS_POWER_W-1:0]);
    for (sum_acc = 0; sum_acc < KD_GHS_ACCS; sum_acc = sum_acc + 1) begin
      ghs_merge_sum = ghs_merge_sum ^ ghs_acc[sum_acc];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_valid <= 1'b0;
      hash       <= {KD_BLK_W{1'b0}};
    end else begin
      hash_valid <= ghs_merge_step == MERGE_DONE && !zeroize &&
                    !(hkey_valid && hkey_slot == ghs_merge_slot);
      if (ghs_merge_step == MERGE_DONE) begin
        hash <= ghs_merge_sum;
      end
    end
  end

endmodule
