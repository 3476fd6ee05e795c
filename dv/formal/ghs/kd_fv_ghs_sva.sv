// GHASH block schedule, accumulator chain and hash timing properties as concurrent assertions

// The disable conditions read rst_n inside clocked properties, which Verilator flags.
/* verilator lint_off SYNCASYNCNET */
module kd_fv_ghs_sva #(
    parameter BLOCKS = 15232
) (
    input logic       clk,
    input logic       rst_n,
    input logic       zeroize,
    input logic       hkey_valid,
    input logic       hkey_slot,
    input logic [1:0] slot_ready,
    input logic       in_valid,
    input logic [8:0] in_widx,
    input logic       in_start,
    input logic       in_end,
    input logic       in_abort,
    input logic       in_slot,
    input logic       hash_valid,
    input logic [2:0] mul_valid,
    input logic [4:0] mul_tag   [3],
    input logic [2:0] first,
    input logic [4:0] power     [3],
    input logic [2:0] prod_valid,
    input logic [4:0] prod_tag  [3]
);

  localparam int ACCS = 15;
  localparam int TAIL_FIRST = BLOCKS - ACCS;
  localparam int HASH_DELAY = 13;

  function automatic int word_blocks(int widx);
    int rw = widx % 102;
    if (rw == 0) return 1;
    if (rw == 95) return 2;
    if (rw > 95) return 0;
    return (rw % 2) ? 3 : 2;
  endfunction

  // the SMF at the input, as the caller gives it
  logic open;
  logic good;
  logic slot;
  int   count;
  int   id;
  wire  begin_now = in_valid && in_start;
  wire  take = begin_now || (in_valid && open && !in_abort);
  wire  kill = (in_abort && open) || zeroize;
  wire  good_now = begin_now ? slot_ready[in_slot] : good;
  wire  slot_now = begin_now ? in_slot : slot;
  wire  reload = hkey_valid && hkey_slot == slot_now;
  wire  end_taken = take && in_end && good_now && !reload && !zeroize;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open  <= 1'b0;
      good  <= 1'b0;
      slot  <= 1'b0;
      count <= 0;
      id    <= 0;
    end else begin
      if (zeroize) begin
        open <= 1'b0;
        good <= 1'b0;
      end else begin
        if (take) open <= !in_end;
        else if (kill) open <= 1'b0;
        good <= good_now && !reload;
        slot <= slot_now;
      end
      if (begin_now) id <= id + 1;
      if (take) count <= (in_start ? 0 : count) + word_blocks(in_widx);
    end
  end

  // words on their way to the multipliers
  logic [2:0] stage_valid;
  int         stage_before[3];
  int         stage_count [3];
  int         stage_id    [3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[1] && !kill, stage_valid[0] && !kill, take && !zeroize};
    end
  end

  always_ff @(posedge clk) begin
    stage_before[0] <= in_start ? 0 : count;
    stage_count[0]  <= word_blocks(in_widx);
    stage_id[0]     <= in_start ? id + 1 : id;
    for (int stage = 1; stage < 3; stage++) begin
      stage_before[stage] <= stage_before[stage-1];
      stage_count[stage]  <= stage_count[stage-1];
      stage_id[stage]     <= stage_id[stage-1];
    end
  end

  // Every accumulator's token: the SMF and chain position of the product it holds, and the products
  // in flight. A product the checker did not expect leaves no token.
  int   token_id   [ACCS];
  int   token_chain[ACCS];
  logic token_known[ACCS];
  int   flight_id  [3][4];
  int   flight_blk [3][4];
  logic [3:0] flight_known[3];
  int   in_flight  [ACCS];

  always_comb begin
    for (int acc = 0; acc < ACCS; acc++) in_flight[acc] = 0;
    for (int lane = 0; lane < 3; lane++) begin
      for (int stage = 0; stage < 4; stage++) begin
        if (flight_known[lane][stage]) begin
          in_flight[flight_blk[lane][stage]%ACCS]++;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int acc = 0; acc < ACCS; acc++) token_known[acc] <= 1'b0;
      for (int lane = 0; lane < 3; lane++) flight_known[lane] <= '0;
    end else begin
      for (int lane = 0; lane < 3; lane++) begin
        flight_known[lane] <= zeroize ? 4'd0 : {
          flight_known[lane][2:0],
          mul_valid[lane] && mul_tag[lane][4] && stage_valid[2] && lane < stage_count[2]
        };
        flight_id[lane][0] <= stage_id[2];
        flight_blk[lane][0] <= stage_before[2] + lane;
        for (int stage = 1; stage < 4; stage++) begin
          flight_id[lane][stage]  <= flight_id[lane][stage-1];
          flight_blk[lane][stage] <= flight_blk[lane][stage-1];
        end
        if (prod_valid[lane] && prod_tag[lane][4]) begin
          token_known[prod_tag[lane][3:0]] <= flight_known[lane][3];
          token_id[prod_tag[lane][3:0]]    <= flight_id[lane][3];
          token_chain[prod_tag[lane][3:0]] <= flight_blk[lane][3] / ACCS;
        end
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < 3; lane++) begin : g_lane
      wire expected = stage_valid[2] && lane < stage_count[2];
      wire payload = mul_valid[lane] && mul_tag[lane][4];
      int  block;
      int  acc;
      assign block = stage_before[2] + lane;
      assign acc   = block % ACCS;

      a_issued_once :
      assert property (@(posedge clk) disable iff (!rst_n) payload == expected)
      else
        $error(
            "lane %0d: payload block issued %0b, expected %0b",
            lane,
            $sampled(
                payload
            ),
            $sampled(
                expected
            )
        );

      a_accumulator :
      assert property (@(posedge clk) disable iff (!rst_n) expected |-> mul_tag[lane][3:0] == acc)
      else
        $error(
            "block %0d issued to accumulator %0d", $sampled(block), $sampled(mul_tag[lane][3:0])
        );

      a_chain_first :
      assert property (@(posedge clk) disable iff (!rst_n) expected |-> first[lane] == (block < ACCS))
      else $error("block %0d with first flag %0b", $sampled(block), $sampled(first[lane]));

      a_power :
      assert property (@(posedge clk) disable iff (!rst_n)
          expected |-> power[lane] == (block >= TAIL_FIRST ? BLOCKS - block : ACCS - 1))
      else $error("block %0d with power index %0d", $sampled(block), $sampled(power[lane]));

      a_chain_holds_previous :
      assert property (@(posedge clk) disable iff (!rst_n)
          expected && block >= ACCS |-> in_flight[acc] == 0 && token_known[acc] &&
          token_id[acc] == stage_id[2] && token_chain[acc] == block / ACCS - 1)
      else
        $error(
            "block %0d read accumulator %0d without the product of block %0d",
            $sampled(
                block
            ),
            $sampled(
                acc
            ),
            $sampled(
                block
            ) - ACCS
        );
    end
  endgenerate

  // the hash: thirteen cycles after a good last word unless a zeroize or a key load of its slot
  logic [HASH_DELAY-1:0] end_q;
  logic                  end_slot;
  int                    end_id;
  wire                   cancel = zeroize || (hkey_valid && hkey_slot == end_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q <= '0;
    end else begin
      end_q <= {end_q[HASH_DELAY-2:0] & ~{HASH_DELAY - 1{zeroize}}, end_taken};
      if (end_taken) begin
        end_slot <= slot_now;
        end_id   <= id;
      end
    end
  end

  a_hash_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_taken && !hkey_valid ##1 !cancel [* HASH_DELAY - 1] |=> hash_valid)
  else $error("hash missing 13 cycles after the last word");

  a_hash_only_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) hash_valid |-> end_q[HASH_DELAY-1])
  else $error("hash without a good last word 13 cycles before");

  a_chain_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_taken && !hkey_valid ##1 !cancel [* HASH_DELAY - 1] |->
      chains_complete(
      end_id
  ))
  else $error("accumulators incomplete when the hash is read");

  function automatic int flight_of(int acc, int smf);
    int products = 0;
    for (int lane = 0; lane < 3; lane++) begin
      for (int stage = 0; stage < 4; stage++) begin
        if (flight_known[lane][stage] && flight_id[lane][stage] == smf &&
            flight_blk[lane][stage] % ACCS == acc) begin
          products++;
        end
      end
    end
    return products;
  endfunction

  function automatic logic chains_complete(int smf);
    for (int acc = 0; acc < ACCS; acc++) begin
      if (!token_known[acc] || token_id[acc] != smf || flight_of(
              acc, smf
          ) != 0 || token_chain[acc] != (BLOCKS - 1 - acc) / ACCS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endmodule

bind kd_ghs kd_fv_ghs_sva #(
    .BLOCKS(BLOCKS)
) u_fv_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .zeroize   (zeroize),
    .hkey_valid(hkey_valid),
    .hkey_slot (hkey_slot),
    .slot_ready(slot_ready),
    .in_valid  (in_valid),
    .in_widx   (in_widx),
    .in_start  (in_start),
    .in_end    (in_end),
    .in_abort  (in_abort),
    .in_slot   (in_slot),
    .hash_valid(hash_valid),
    .mul_valid (ghs_mul_valid),
    .mul_tag   (ghs_mul_tag),
    .first     (ghs_first_s2),
    .power     (ghs_power_s2),
    .prod_valid(ghs_prod_valid),
    .prod_tag  (ghs_prod_tag)
);
