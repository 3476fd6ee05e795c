// Formal harness for the GHASH block schedule, the accumulator chains and the hash timing
module kd_fv_ghs #(
    parameter START_GAP = 7,
    parameter BLOCKS = 26,
    parameter END_WIDX = 10
) (
    input wire         clk,
    input wire         rst_n_in,
    input wire         zeroize,
    input wire         hkey_valid,
    input wire         hkey_slot,
    input wire [127:0] hkey,
    input wire         in_valid,
    input wire         in_start,
    input wire         in_abort,
    input wire         in_slot,
    input wire [  8:0] idle_widx,
    input wire         aad_valid,
    input wire [  3:0] track_acc_in
);

  localparam TAIL_FIRST = BLOCKS - 15;
  localparam HASH_DELAY = 13;
  localparam [10:0] LAST_CHAIN_LOW = BLOCKS / 15;
  localparam [10:0] LAST_CHAIN_HIGH = BLOCKS / 15 - 1;
  localparam [3:0] ACC_SPLIT = BLOCKS % 15;
  localparam [14:0] SMF_COUNT = {LAST_CHAIN_LOW, ACC_SPLIT};

  // reset first, then free
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  wire rst_n = started_q && rst_n_in;

  // one accumulator, chosen freely and then held, whose chain is followed token by token
  reg [3:0] track_acc_q;

  always @(posedge clk) begin
    if (!started_q) begin
      track_acc_q <= track_acc_in;
    end
  end

  always @* begin
    assume (track_acc_q < 4'd15);
  end

  // payload blocks that a word completes, from the row layout
  function automatic [1:0] word_blocks(input [8:0] widx);
    reg [8:0] rw;
    begin
      rw = widx >= 9'd306 ? widx - 9'd306 : widx >= 9'd204 ? widx - 9'd204 :
          widx >= 9'd102 ? widx - 9'd102 : widx;
      if (rw == 9'd0) word_blocks = 2'd1;
      else if (rw == 9'd95) word_blocks = 2'd2;
      else if (rw > 9'd95) word_blocks = 2'd0;
      else word_blocks = rw[0] ? 2'd3 : 2'd2;
    end
  endfunction

  // payload blocks of a frame ahead of a word
  function automatic [13:0] blocks_before(input [8:0] widx);
    reg [8:0] rw;
    reg [1:0] row;
    begin
      row = widx >= 9'd306 ? 2'd3 : widx >= 9'd204 ? 2'd2 : widx >= 9'd102 ? 2'd1 : 2'd0;
      rw  = widx - 9'd102 * row;
      if (rw == 9'd0) blocks_before = 14'd238 * row;
      else if (rw > 9'd95) blocks_before = 14'd238 * row + 14'd238;
      else blocks_before = 14'd238 * row + 14'd1 + 14'd3 * rw[8:1] + 14'd2 * ((rw - 9'd1) >> 1);
    end
  endfunction

  // block count in whole chains and position in the chain cycle
  function automatic [14:0] count_add(input [10:0] chains, input [3:0] phase, input [1:0] add);
    reg [4:0] sum;
    begin
      sum = {1'b0, phase} + {3'd0, add};
      count_add = sum >= 5'd15 ? {chains + 11'd1, sum[3:0] - 4'd15} : {chains, sum[3:0]};
    end
  endfunction

  function automatic [13:0] flat(input [10:0] chains, input [3:0] phase);
    flat = {chains, 4'd0} - {3'd0, chains} + {10'd0, phase};
  endfunction

  // The caller's word stream. Words of an open SMF follow in order from word 0 of frame 0. The SMF
  // is cut to BLOCKS payload blocks and ends on word END_WIDX, and the unit is built for that size.
  // Other words carry any index and are not taken. A new SMF starts no sooner than START_GAP cycles
  // after the last one ended, as the six words after the last payload word give, and while one is
  // open only after its third word (a jump of MFAS).
  reg         open_q;
  reg         good_q;
  reg         slot_q;
  reg  [ 3:0] frame_q;
  reg  [ 8:0] widx_q;
  reg  [10:0] chains_q;
  reg  [ 3:0] phase_q;
  reg  [ 1:0] id_q;
  reg  [ 3:0] since_end_q;
  reg  [ 1:0] starts_q;

  wire [ 1:0] slot_ready = u_dut.slot_ready;
  wire [ 8:0] in_widx = in_start ? 9'd0 : open_q ? widx_q : idle_widx;
  wire        begin_now = in_valid && in_start;
  wire        take = begin_now || (in_valid && open_q && !in_abort);
  wire        in_end = take && !in_start && frame_q == 4'd0 && widx_q == END_WIDX;
  wire        kill = (in_abort && open_q) || zeroize;
  wire        good_now = begin_now ? slot_ready[in_slot] : good_q;
  wire        slot_now = begin_now ? in_slot : slot_q;
  wire        reload = hkey_valid && hkey_slot == slot_now;
  wire [10:0] word_chains = in_start ? 11'd0 : chains_q;
  wire [ 3:0] word_phase = in_start ? 4'd0 : phase_q;
  wire [ 3:0] word_frame = in_start ? 4'd0 : frame_q;
  wire [ 1:0] word_count = word_blocks(in_widx);
  wire [14:0] word_after = count_add(word_chains, word_phase, word_count);

  always @* begin
    assume (!in_start || in_valid);
    assume (!in_start || !in_abort);
    assume (!in_start || !open_q || widx_q >= 9'd3);
    assume (idle_widx < 9'd408);
    if (in_start && since_end_q + 4'd1 < START_GAP) begin
      assume (!in_valid);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      good_q      <= 1'b0;
      slot_q      <= 1'b0;
      frame_q     <= 4'd0;
      widx_q      <= 9'd0;
      chains_q    <= 11'd0;
      phase_q     <= 4'd0;
      id_q        <= 2'd0;
      since_end_q <= 4'hf;
      starts_q    <= 2'd0;
    end else begin
      if (zeroize) begin
        open_q <= 1'b0;
        good_q <= 1'b0;
      end else begin
        if (take) begin
          open_q <= !in_end;
        end else if (kill) begin
          open_q <= 1'b0;
        end
        good_q <= good_now && !reload;
        slot_q <= slot_now;
      end
      if (begin_now) begin
        id_q <= id_q + 2'd1;
      end
      if (take) begin
        {chains_q, phase_q} <= word_after;
        widx_q <= in_widx == 9'd407 ? 9'd0 : in_widx + 9'd1;
        frame_q <= in_widx == 9'd407 ? word_frame + 4'd1 : word_frame;
      end
      if (in_end) begin
        starts_q <= 2'd0;
      end else if (begin_now && starts_q != 2'd3) begin
        starts_q <= starts_q + 2'd1;
      end
      if (in_end) begin
        since_end_q <= 4'd0;
      end else if (since_end_q != 4'hf) begin
        since_end_q <= since_end_q + 4'd1;
      end
    end
  end

  wire         hash_valid;
  wire [127:0] hash;

  kd_ghs #(
      .BLOCKS(BLOCKS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .zeroize   (zeroize),
      .hkey_valid(hkey_valid),
      .hkey_slot (hkey_slot),
      .hkey      (hkey),
      .slot_ready(),
      .in_valid  (in_valid),
      .in_widx   (in_widx),
      .in_data   (320'd0),
      .in_start  (in_start),
      .in_end    (in_end),
      .in_abort  (in_abort),
      .in_slot   (in_slot),
      .aad_valid (aad_valid),
      .aad_data  (128'd0),
      .hash_valid(hash_valid),
      .hash      (hash)
  );

  // Words on their way to the multipliers, one stage per cycle. A word leaves three cycles after
  // it is taken unless an abort of its SMF or a zeroize comes in between.
  reg     [ 2:0] word_valid_q;
  reg     [ 2:0] word_start_q;
  reg     [ 2:0] word_end_q;
  reg     [10:0] word_chains_q[0:2];
  reg     [ 3:0] word_phase_q [0:2];
  reg     [ 1:0] word_count_q [0:2];
  reg     [ 1:0] word_id_q    [0:2];
  reg     [ 3:0] word_frame_q [0:2];
  reg     [ 8:0] word_widx_q  [0:2];

  integer        stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 3'b000;
    end else begin
      word_valid_q <= {word_valid_q[1] && !kill, word_valid_q[0] && !kill, take && !zeroize};
    end
  end

  always @(posedge clk) begin
    word_start_q[0]  <= in_start;
    word_end_q[0]    <= in_end && good_now && !reload;
    word_chains_q[0] <= word_chains;
    word_phase_q[0]  <= word_phase;
    word_count_q[0]  <= word_count;
    word_id_q[0]     <= in_start ? id_q + 2'd1 : id_q;
    word_frame_q[0]  <= word_frame;
    word_widx_q[0]   <= in_widx;
    for (stage = 1; stage < 3; stage = stage + 1) begin
      word_start_q[stage]  <= word_start_q[stage-1];
      word_end_q[stage]    <= word_end_q[stage-1];
      word_chains_q[stage] <= word_chains_q[stage-1];
      word_phase_q[stage]  <= word_phase_q[stage-1];
      word_count_q[stage]  <= word_count_q[stage-1];
      word_id_q[stage]     <= word_id_q[stage-1];
      word_frame_q[stage]  <= word_frame_q[stage-1];
      word_widx_q[stage]   <= word_widx_q[stage-1];
    end
  end

  // the blocks of the word at the issue stage
  wire [14:0] lane_pos[0:2];
  wire [2:0] lane_expected;
  wire [2:0] lane_payload;
  wire [2:0] lane_aad;

  genvar lane;
  generate
    for (lane = 0; lane < 3; lane = lane + 1) begin : g_lane
      assign lane_pos[lane] = count_add(word_chains_q[2], word_phase_q[2], lane);
      assign lane_expected[lane] = word_valid_q[2] && lane < word_count_q[2];
      assign lane_payload[lane] = u_dut.ghs_mul_valid[lane] && u_dut.ghs_mul_tag[lane][4];
      assign lane_aad[lane] = u_dut.ghs_mul_valid[lane] && !u_dut.ghs_mul_tag[lane][4];

      wire [10:0] chains = lane_pos[lane][14:4];
      wire [ 3:0] phase = lane_pos[lane][3:0];
      wire [13:0] index = flat(chains, phase);
      wire [ 4:0] power = index >= TAIL_FIRST ? BLOCKS - index : 5'd14;

      always @(posedge clk) begin
        if (rst_n) begin
          a_issued_once : assert (lane_payload[lane] == lane_expected[lane]);
          if (lane_expected[lane]) begin
            a_accumulator : assert (u_dut.ghs_mul_tag[lane][3:0] == phase);
            a_chain_first : assert (u_dut.ghs_first_s2[lane] == (chains == 11'd0));
            a_power : assert (u_dut.ghs_power_s2[lane] == power);
          end
        end
      end
    end
  endgenerate

  // The tracked accumulator: its products in flight and the block whose product it holds, as a
  // token of SMF and chain position. A product of a block that the harness did not expect leaves an
  // unknown token.
  reg  [ 3:0] flight_valid_q;
  reg  [ 3:0] flight_known_q;
  reg  [10:0] flight_chain_q                                       [0:3];
  reg  [ 1:0] flight_id_q                                          [0:3];
  reg         token_known_q;
  reg  [10:0] token_chain_q;
  reg  [ 1:0] token_id_q;

  // SMFs counted as their first word reaches the multipliers, so that an SMF killed before then
  // takes no number
  reg  [ 1:0] epoch_q;
  wire        start_issue = word_valid_q[2] && word_start_q[2];
  wire [ 1:0] issue_epoch = start_issue ? epoch_q + 2'd1 : epoch_q;

  reg  [ 2:0] epoch_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q     <= 2'd0;
      epoch_age_q <= 3'd7;
    end else begin
      epoch_q <= issue_epoch;
      if (word_valid_q[2] && word_start_q[2]) begin
        epoch_age_q <= 3'd0;
      end else if (epoch_age_q != 3'd7) begin
        epoch_age_q <= epoch_age_q + 3'd1;
      end
    end
  end

  reg            issue_tracked;
  reg            issue_known;
  reg     [10:0] issue_chain;
  reg            write_tracked;
  integer        scan;

  always @* begin
    issue_tracked = 1'b0;
    issue_known   = 1'b0;
    issue_chain   = 11'd0;
    write_tracked = 1'b0;
    for (scan = 0; scan < 3; scan = scan + 1) begin
      if (lane_payload[scan] && u_dut.ghs_mul_tag[scan][3:0] == track_acc_q) begin
        issue_tracked = 1'b1;
        issue_known   = lane_expected[scan] && lane_pos[scan][3:0] == track_acc_q;
        issue_chain   = lane_pos[scan][14:4];
      end
      if (u_dut.ghs_prod_valid[scan] && u_dut.ghs_prod_tag[scan] == {1'b1, track_acc_q}) begin
        write_tracked = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= 4'd0;
      token_known_q  <= 1'b0;
    end else begin
      flight_valid_q <= zeroize ? 4'd0 : {flight_valid_q[2:0], issue_tracked};
      // A token two SMFs old is dropped, so that the two-bit SMF number never wraps onto it.
      if (flight_valid_q[3]) begin
        token_known_q <= flight_known_q[3] && !(start_issue && flight_id_q[3] != epoch_q);
        token_chain_q <= flight_chain_q[3];
        token_id_q    <= flight_id_q[3];
      end else if (start_issue && token_id_q != epoch_q) begin
        token_known_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    flight_known_q    <= {flight_known_q[2:0], issue_known};
    flight_chain_q[0] <= issue_chain;
    flight_id_q[0]    <= issue_epoch;
    for (stage = 1; stage < 4; stage = stage + 1) begin
      flight_chain_q[stage] <= flight_chain_q[stage-1];
      flight_id_q[stage]    <= flight_id_q[stage-1];
    end
  end

  // The hash: thirteen cycles after a good last word, unless a zeroize or a key load of the slot
  // comes in between, and never otherwise. The accumulators are read in the cycle before.
  reg  [HASH_DELAY-1:0] end_q;
  reg  [HASH_DELAY-1:0] end_clean_q;
  reg  [           1:0] end_id_q                                              [0:HASH_DELAY-1];
  reg                   end_slot_q;
  wire                  end_taken = in_end && good_now && !reload && !zeroize;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q       <= {HASH_DELAY{1'b0}};
      end_clean_q <= {HASH_DELAY{1'b0}};
    end else begin
      end_q <= {end_q[HASH_DELAY-2:0] & ~{HASH_DELAY - 1{zeroize}}, end_taken};
      end_clean_q <= {
        end_clean_q[HASH_DELAY-2:0] &
                      ~{HASH_DELAY - 1{zeroize || (hkey_valid && hkey_slot == end_slot_q)}},
        end_taken && !hkey_valid
      };
    end
  end

  reg [1:0] end_epoch_q;

  always @(posedge clk) begin
    if (end_taken) begin
      end_slot_q <= slot_now;
    end
    if (word_valid_q[2] && word_end_q[2]) begin
      end_epoch_q <= issue_epoch;
    end
    end_id_q[0] <= id_q;
    for (stage = 1; stage < HASH_DELAY; stage = stage + 1) begin
      end_id_q[stage] <= end_id_q[stage-1];
    end
  end

  // blocks issued so far in the SMF at the issue stage
  reg         issued_live_q;
  reg  [ 1:0] issued_id_q;
  reg  [ 1:0] issued_word_id_q;
  reg  [10:0] issued_chains_q;
  reg  [ 3:0] issued_phase_q;
  wire [14:0] after_s2 = count_add(word_chains_q[2], word_phase_q[2], word_count_q[2]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_live_q <= 1'b0;
    end else if (zeroize) begin
      issued_live_q <= 1'b0;
    end else if (word_valid_q[2]) begin
      issued_live_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (word_valid_q[2]) begin
      issued_id_q <= issue_epoch;
      issued_word_id_q <= word_id_q[2];
      {issued_chains_q, issued_phase_q} <= after_s2;
    end
  end

  wire [10:0] last_chain = track_acc_q < ACC_SPLIT ? LAST_CHAIN_LOW : LAST_CHAIN_HIGH;
  wire [ 3:0] flight_of_end;

  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_end_flight
      assign flight_of_end[lane] = flight_valid_q[lane] && flight_id_q[lane] == end_epoch_q;
    end
  endgenerate
  wire read_now = end_clean_q[HASH_DELAY-2] && !zeroize && !(hkey_valid && hkey_slot == end_slot_q);

  always @(posedge clk) begin
    if (rst_n) begin
      a_write_tracked : assert (write_tracked == flight_valid_q[3]);
      if (issue_known && issue_chain != 11'd0) begin
        a_chain_holds_previous :
        assert (flight_valid_q == 4'd0 && token_known_q &&
                                         token_id_q == issue_epoch &&
                                         token_chain_q == issue_chain - 11'd1);
      end
      if (read_now) begin
        a_chain_complete :
        assert (flight_of_end == 4'd0 && token_known_q &&
                                   token_id_q == end_epoch_q &&
                                   token_chain_q == last_chain);
      end
      a_hash_in_time : assert (!end_clean_q[HASH_DELAY-1] || hash_valid);
      a_hash_only_after_end : assert (!hash_valid || end_q[HASH_DELAY-1]);
      if (in_end) begin
        a_end_count : assert (word_after == SMF_COUNT);
      end
    end
    c_hash : cover (rst_n && hash_valid);
  end

  // count and SMF after the word ahead of each stage, or after the last word issued
  wire [14:0] after_s0 = count_add(word_chains_q[0], word_phase_q[0], word_count_q[0]);
  wire [14:0] after_s1 = count_add(word_chains_q[1], word_phase_q[1], word_count_q[1]);
  reg [14:0] ahead_count[0:3];
  reg [ 1:0] ahead_id   [0:3];

  always @* begin
    ahead_count[2] = {issued_chains_q, issued_phase_q};
    ahead_id[2]    = issued_word_id_q;
    ahead_count[1] = word_valid_q[2] ? after_s2 : ahead_count[2];
    ahead_id[1]    = word_valid_q[2] ? word_id_q[2] : ahead_id[2];
    ahead_count[0] = word_valid_q[1] ? after_s1 : ahead_count[1];
    ahead_id[0]    = word_valid_q[1] ? word_id_q[1] : ahead_id[1];
    ahead_count[3] = word_valid_q[0] ? after_s0 : ahead_count[0];
    ahead_id[3]    = word_valid_q[0] ? word_id_q[0] : ahead_id[0];
  end

  // Helper invariants for the induction, each proved with the rest. They tie the harness stages
  // and counts to the unit's own registers and to the word position.
  wire [13:0] count_flat = flat(chains_q, phase_q);
  wire [13:0] position_flat = 14'd952 * frame_q + blocks_before(widx_q);
  wire [13:0] index_dut = u_dut.ghs_next_index;
  wire [ 3:0] acc_dut = u_dut.ghs_next_acc;

  always @(posedge clk) begin
    if (rst_n) begin
      h_open : assert (open_q == u_dut.ghs_open && (!open_q || good_q == u_dut.ghs_good));
      h_slot : assert (!open_q || slot_q == u_dut.ghs_slot);
      h_position :
      assert (!open_q || (count_flat == position_flat && widx_q < 9'd408 &&
                                       frame_q == 4'd0 && widx_q <= END_WIDX &&
                                       phase_q < 4'd15));
      h_stage0 :
      assert (word_valid_q[0] == u_dut.ghs_valid_s0 && (!word_valid_q[0] ||
                         (word_start_q[0] == u_dut.ghs_start_s0 &&
                          word_end_q[0] == u_dut.ghs_end_s0 &&
                          word_widx_q[0] == u_dut.ghs_widx_s0)));
      h_stage1 :
      assert (word_valid_q[1] == u_dut.ghs_valid_s1 && (!word_valid_q[1] ||
                         (word_start_q[1] == u_dut.ghs_start_s1 &&
                          word_end_q[1] == u_dut.ghs_end_s1 &&
                          word_count_q[1] == u_dut.ghs_count_s1)));
      h_stage2 : assert (u_dut.ghs_end_s2 == (word_valid_q[2] && word_end_q[2]));
      h_count0 :
      assert (!word_valid_q[0] || (word_frame_q[0] == 4'd0 &&
                          word_widx_q[0] <= END_WIDX && word_count_q[0] == word_blocks(
          word_widx_q[0]
      ) && word_phase_q[0] < 4'd15 && flat(
          word_chains_q[0], word_phase_q[0]
      ) == 14'd952 * word_frame_q[0] + blocks_before(
          word_widx_q[0]
      )));
      h_count1 :
      assert (!word_valid_q[1] || (word_frame_q[1] == 4'd0 &&
                          word_widx_q[1] <= END_WIDX && word_count_q[1] == word_blocks(
          word_widx_q[1]
      ) && word_phase_q[1] < 4'd15 && flat(
          word_chains_q[1], word_phase_q[1]
      ) == 14'd952 * word_frame_q[1] + blocks_before(
          word_widx_q[1]
      )));
      h_count2 :
      assert (!word_valid_q[2] || (word_frame_q[2] == 4'd0 &&
                          word_widx_q[2] <= END_WIDX && word_count_q[2] == word_blocks(
          word_widx_q[2]
      ) && word_phase_q[2] < 4'd15 && flat(
          word_chains_q[2], word_phase_q[2]
      ) == 14'd952 * word_frame_q[2] + blocks_before(
          word_widx_q[2]
      )));
      h_index1 :
      assert (!word_valid_q[1] || word_start_q[1] || (index_dut == flat(
          word_chains_q[1], word_phase_q[1]
      ) && acc_dut == word_phase_q[1]));
      h_index0 :
      assert (word_valid_q[1] || !word_valid_q[0] || word_start_q[0] || (index_dut == flat(
          word_chains_q[0], word_phase_q[0]
      ) && acc_dut == word_phase_q[0]));
      h_index_open :
      assert (!open_q || word_valid_q[0] || word_valid_q[1] ||
                             (index_dut == count_flat && acc_dut == phase_q));
      h_next_open : assert (!open_q || {chains_q, phase_q} == ahead_count[3]);
      h_next0 :
      assert (!word_valid_q[0] || word_start_q[0] ||
                        ({word_chains_q[0], word_phase_q[0]} == ahead_count[0] &&
                         word_id_q[0] == ahead_id[0]));
      h_next1 :
      assert (!word_valid_q[1] || word_start_q[1] ||
                        ({word_chains_q[1], word_phase_q[1]} == ahead_count[1] &&
                         word_id_q[1] == ahead_id[1]));
      h_one_end : assert ($countones(end_q) <= 1);
      h_end_age : assert (end_q == 13'd0 || (since_end_q <= 4'd12 && end_q[since_end_q]));
      h_young_smf :
      assert (!open_q || since_end_q > 4'd12 || (frame_q == 4'd0 && widx_q <= {5'd0, since_end_q}));
    end
  end

  // helpers for the tracked accumulator: its last issued block, in flight or held
  wire tracked_issued = issued_live_q && (issued_phase_q > track_acc_q || issued_chains_q != 11'd0);
  wire [10:0] tracked_last = issued_phase_q > track_acc_q ? issued_chains_q :
      issued_chains_q - 11'd1;
  wire [13:0] issued_flat = flat(issued_chains_q, issued_phase_q);
  wire [3:0] flight_current;
  wire [13:0] flight_limit[0:3];

  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_flight
      assign flight_current[lane] = flight_valid_q[lane] && flight_id_q[lane] == issued_id_q;
      assign flight_limit[lane]   = flat(flight_chain_q[lane], track_acc_q) + 14'd3 + 14'd3 * lane;

      always @(posedge clk) begin
        if (rst_n && issued_live_q && flight_valid_q[lane] && !flight_current[lane]) begin
          h_flight_old :
          assert (issued_flat <= 14'd3 * lane + 14'd3 && epoch_age_q <= lane &&
                                 flight_id_q[lane] == issued_id_q - 2'd1);
        end
        if (rst_n && issued_live_q && flight_current[lane]) begin
          h_flight_last :
          assert (flight_known_q[lane] && tracked_issued &&
                                  flight_chain_q[lane] == tracked_last &&
                                  issued_flat <= flight_limit[lane]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      h_bounds :
      assert ((!issued_live_q || ({issued_chains_q, issued_phase_q} <= SMF_COUNT &&
                          issued_phase_q < 4'd15)) &&
                         {chains_q, phase_q} <= SMF_COUNT && (!word_valid_q[0] ||
                         {word_chains_q[0], word_phase_q[0]} < SMF_COUNT) && (!word_valid_q[1] ||
                         {word_chains_q[1], word_phase_q[1]} < SMF_COUNT) && (!word_valid_q[2] ||
                         {word_chains_q[2], word_phase_q[2]} < SMF_COUNT));
      h_flight_order :
      assert ((flight_valid_q & ~flight_current) == 4'd0 ||
                               ((flight_valid_q[0] && !flight_current[0]) ? flight_current[3:1] == 3'd0 :
                                (flight_valid_q[1] && !flight_current[1]) ? flight_current[3:2] == 2'd0 :
                                (flight_valid_q[2] && !flight_current[2]) ? !flight_current[3] : 1'b1));
      h_token_recent :
      assert (!token_known_q || token_id_q == epoch_q || token_id_q == epoch_q - 2'd1);
      h_token_landed : assert (!token_known_q || token_id_q != epoch_q || epoch_age_q >= 3'd4);
      h_one_start : assert ($countones(word_valid_q & word_start_q) <= 1);
      h_start_pos :
      assert (!word_valid_q[0] || !word_start_q[0] ||
                            (open_q && frame_q == 4'd0 && widx_q == 9'd1));
      h_flight_live : assert (flight_valid_q == 4'd0 || issued_live_q);
      h_flight_one : assert ($countones(flight_current) <= 1 && $countones(flight_valid_q) <= 2);
      if (issued_live_q && tracked_issued && (flight_current == 4'd0 || tracked_last != 11'd0)) begin
        h_token :
        assert (token_known_q && token_id_q == issued_id_q &&
                          token_chain_q == (flight_current == 4'd0 ? tracked_last :
                                            tracked_last - 11'd1));
      end
      h_live_open : assert (!open_q || word_valid_q != 3'd0 || issued_live_q);
      h_live0 :
      assert (!word_valid_q[0] || word_start_q[0] || word_valid_q[2:1] != 2'd0 || issued_live_q);
      h_live1 : assert (!word_valid_q[1] || word_start_q[1] || word_valid_q[2] || issued_live_q);
      h_epoch : assert (!issued_live_q || issued_id_q == epoch_q);
      h_issue_next :
      assert (!word_valid_q[2] || word_start_q[2] || (issued_live_q &&
                             issued_word_id_q == word_id_q[2] &&
                              {issued_chains_q, issued_phase_q} ==
                              {word_chains_q[2], word_phase_q[2]}));
      h_ids : assert (!open_q || ahead_id[3] == id_q);
      h_word_ids :
      assert ((!word_valid_q[0] || word_id_q[0] == id_q) &&
                           (!word_valid_q[1] || word_id_q[1] == id_q -
                            {1'b0, word_valid_q[0] && word_start_q[0]}) &&
                           (!word_valid_q[2] || word_id_q[2] == id_q -
                            {1'b0, word_valid_q[0] && word_start_q[0]} -
                            {1'b0, word_valid_q[1] && word_start_q[1]}));
      h_end_stages : assert (end_q[2:0] == (word_valid_q & word_end_q));
      h_end_clean : assert ((end_clean_q & ~end_q) == 13'd0);
      h_merge_range : assert (u_dut.ghs_merge_step <= 4'd9);
      if (u_dut.ghs_merge_step != 4'd0) begin
        h_merge_end :
        assert (end_q[u_dut.ghs_merge_step+4'd2] && u_dut.ghs_merge_slot == end_slot_q);
      end
      if (end_q[12:3] != 10'd0) begin
        h_merge_end_slot : assert (u_dut.ghs_slot_s2 == end_slot_q || !end_q[3]);
      end
      if (end_q[6:0] != 7'd0) begin
        h_end_closed : assert (!open_q && starts_q == 2'd0);
      end
      if (end_q != 13'd0) begin
        h_start_late :
        assert ((!word_valid_q[0] || !word_start_q[0] ||
                                (starts_q != 2'd0 && since_end_q >= START_GAP)) &&
                               (!word_valid_q[1] || !word_start_q[1] ||
                                (starts_q != 2'd0 && since_end_q >= START_GAP + 1)) &&
                               (!word_valid_q[2] || !word_start_q[2] ||
                                (starts_q != 2'd0 && since_end_q >= START_GAP + 2)));
        h_end_id :
        assert (id_q == end_id_q[since_end_q] + starts_q && (starts_q != 2'd3 ||
                           since_end_q >= 4'd11));
      end
      if (end_q[9:7] != 3'd0) begin
        h_end_landed : assert (flight_current == 4'd0);
      end
      if (end_q[9:3] != 7'd0) begin
        h_end_issued :
        assert (issued_live_q && issued_id_q == end_epoch_q &&
                               {issued_chains_q, issued_phase_q} == SMF_COUNT);
      end
      if (end_q[11:7] != 5'd0) begin
        h_end_held :
        assert (token_known_q && token_id_q == end_epoch_q && token_chain_q == last_chain);
      end
    end
  end

  generate
    for (lane = 1; lane < 10; lane = lane + 1) begin : g_merge
      always @(posedge clk) begin
        if (rst_n && end_clean_q[lane+2]) begin
          h_merge_step : assert (u_dut.ghs_merge_step == lane);
        end
      end
    end
  endgenerate

endmodule
