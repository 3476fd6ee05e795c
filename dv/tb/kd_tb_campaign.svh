// Fault campaign over both directions, included into kd_tb_tests

  // fault kinds
  localparam int FK_BITS = 0;
  localparam int FK_BURST = 1;
  localparam int FK_SLIP = 2;
  localparam int FK_CUT_LANE = 3;
  localparam int FK_CUT_ALL = 4;
  localparam int FK_LRX_SINGLE = 5;
  localparam int FK_LRX_DOUBLE = 6;
  localparam int FK_FDEC_SINGLE = 7;
  localparam int FK_FDEC_DOUBLE = 8;
  localparam int FK_STX_SINGLE = 9;
  localparam int FK_STX_DOUBLE = 10;
  localparam int FK_SRX_SINGLE = 11;
  localparam int FK_SRX_DOUBLE = 12;
  localparam int FK_CODEWORD = 13;
  localparam int FAULT_KINDS = 14;
  localparam string FAULT_NAME[FAULT_KINDS] = '{
      "bit errors",
      "burst",
      "word slip",
      "one-lane cut",
      "all-lane cut",
      "deskew single",
      "deskew double",
      "row buffer single",
      "row buffer double",
      "transmit delay single",
      "transmit delay double",
      "receive delay single",
      "receive delay double",
      "overhead codeword"
  };

  // the faults of one lane: burst, word slip and one-lane cut, binned by lane quarter
  localparam int LANE_KINDS = 3;
  localparam int LANE_GROUPS = 4;
  localparam int LANE_GROUP_SIZE = LANES / LANE_GROUPS;

  // receiver state at a key switch
  localparam int AT_SYNC = 0;
  localparam int AT_RECOVERY = 1;
  localparam int AT_LOF = 2;
  localparam string SWITCH_STATE_NAME[3] = '{"sync", "recovery", "LOF"};

  // RX_STATE value of Sync
  localparam int RX_STATE_SYNC = 1;

  int campaign_faults = 40;

  // fault intervals
  localparam int GAP_MIN_NS = 2000;
  localparam int GAP_MAX_NS = 15000;

  // +DECK: the faults at the shortest interval and a key switch per receiver state and direction,
  // the shortest campaign that fills every bin
  bit deck = 0;
  int deck_slot[2];
  bit deck_switching[2] = '{0, 0};
  bit deck_lane_cut_done[2] = '{0, 0};
  int switches_seen[2] = '{0, 0};

  int fault_hits[FAULT_KINDS][2];
  int lane_hits[LANE_KINDS][LANE_GROUPS];
  int switch_hits[2][3];
  int receiver_state[2] = '{AT_SYNC, AT_SYNC};
  int lane_deck[LANE_KINDS][$];

  // SECDED injections per instance (0 A, 1 B): deskew, row buffer, transmit and receive delay
  // buffers, single then double
  localparam int ECC_BUFFERS = 4;
  localparam string ECC_COUNTER[ECC_BUFFERS][2] = '{
      '{"LRX_ECC_CORR", "LRX_ECC_UNCORR"},
      '{"FDEC_ECC_CORR", "FDEC_ECC_UNCORR"},
      '{"STX_ECC_CORR", "STX_ECC_UNCORR"},
      '{"SRX_ECC_CORR", "SRX_ECC_UNCORR"}
  };
  int ecc_injected[2][ECC_BUFFERS][2];

  int faults_running = 0;
  int ber_faults[2] = '{0, 0};
  int cuts[2][LANES];
  bit switch_cut_done[2] = '{0, 0};
  bit campaign_running = 0;

  // sample values of the covergroups
  int cov_kind;
  int cov_direction;
  int cov_lane_kind;
  int cov_lane_group;
  int cov_switch_direction;
  int cov_switch_state;

  covergroup campaign_faults_cg;
    kind: coverpoint cov_kind {bins kind[] = {[0 : FAULT_KINDS - 1]};}
    direction: coverpoint cov_direction {bins a_to_b = {0}; bins b_to_a = {1};}
    kind_by_direction: cross kind, direction;
  endgroup

  covergroup campaign_lanes_cg;
    lane_kind: coverpoint cov_lane_kind {bins burst = {0}; bins slip = {1}; bins cut = {2};}
    lane_group: coverpoint cov_lane_group {bins group[] = {[0 : LANE_GROUPS - 1]};}
    kind_by_lane: cross lane_kind, lane_group;
  endgroup

  covergroup campaign_switches_cg;
    switch_direction: coverpoint cov_switch_direction {bins a_to_b = {0}; bins b_to_a = {1};}
    receiver: coverpoint cov_switch_state {bins sync = {AT_SYNC}; bins recovery = {AT_RECOVERY};
                                           bins lof = {AT_LOF};}
    switch_by_state: cross switch_direction, receiver;
  endgroup

  campaign_faults_cg faults_cg = new();
  campaign_lanes_cg lanes_cg = new();
  campaign_switches_cg switches_cg = new();

  // per direction: 0 A to B (A transmits, B receives), 1 B to A
  function automatic string direction_name(input int direction);
    return direction == 0 ? "A to B" : "B to A";
  endfunction

  task automatic inject_at(input bit is_a, input logic [31:0] bits);
    if (is_a) tb_otne.u_apb_a.inject(bits);
    else tb_otne.u_apb_b.inject(bits);
  endtask

  task automatic read_status(input bit is_a, output logic [31:0] status);
    if (is_a) tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, status);
    else tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status);
  endtask

  // one counter through a snapshot that clears nothing
  task automatic read_counter(input bit is_a, input string name, output int unsigned value);
    logic [31:0] word;
    if (is_a) begin
      tb_otne.u_apb_a.sequence_lock.get(1);
      tb_otne.u_apb_a.command(tb_otne.u_apb_a.CMD_SNAPSHOT);
      tb_otne.u_apb_a.read(tb_otne.u_apb_a.CNT_BASE + 4 * tb_otne.u_apb_a.counter_index(name),
                           word);
      tb_otne.u_apb_a.sequence_lock.put(1);
    end else begin
      tb_otne.u_apb_b.sequence_lock.get(1);
      tb_otne.u_apb_b.command(tb_otne.u_apb_b.CMD_SNAPSHOT);
      tb_otne.u_apb_b.read(tb_otne.u_apb_b.CNT_BASE + 4 * tb_otne.u_apb_b.counter_index(name),
                           word);
      tb_otne.u_apb_b.sequence_lock.put(1);
    end
    value = word;
  endtask

  // channel of a direction
  function automatic int channel_skew(input int direction, input int lane);
    return direction == 0 ? tb_otne.u_ch_ab.skew[lane] : tb_otne.u_ch_ba.skew[lane];
  endfunction

  function automatic void channel_ber(input int direction, input int inverse);
    if (direction == 0) tb_otne.u_ch_ab.ber_inverse = inverse;
    else tb_otne.u_ch_ba.ber_inverse = inverse;
  endfunction

  task automatic channel_cut(input int direction, input int lane, input bit on);
    cuts[direction][lane] += on ? 1 : -1;
    if (direction == 0) tb_otne.u_ch_ab.set_cut(lane, cuts[direction][lane] > 0);
    else tb_otne.u_ch_ba.set_cut(lane, cuts[direction][lane] > 0);
  endtask

  function automatic int channel_mfas(input int direction);
    return direction == 0 ? tb_otne.u_ch_ab.in_mfas : tb_otne.u_ch_ba.in_mfas;
  endfunction

  function automatic bit channel_flips_pending(input int direction);
    return direction == 0 ? tb_otne.u_ch_ab.flip_mfas >= 0 : tb_otne.u_ch_ba.flip_mfas >= 0;
  endfunction

  task automatic plan_codeword(input int direction, input int position);
    if (direction == 0) tb_otne.u_ch_ab.plan_uncorrectable(position / ROW_BYTES, position % ROW_BYTES);
    else tb_otne.u_ch_ba.plan_uncorrectable(position / ROW_BYTES, position % ROW_BYTES);
  endtask

  // first counter of a transmit slot, as the line monitor was last told
  function automatic longint unsigned monitor_start(input int direction, input int slot);
    return direction == 0 ? tb_otne.u_mon_a.start_ctr[slot] : tb_otne.u_mon_b.start_ctr[slot];
  endfunction

  // lanes are dealt by quarter, so four faults of one kind hit every quarter
  function automatic int next_lane(input int lane_kind);
    int group;
    if (lane_deck[lane_kind].size() == 0) begin
      for (int g = 0; g < LANE_GROUPS; g++) lane_deck[lane_kind].push_back(g);
      lane_deck[lane_kind].shuffle();
    end
    group = lane_deck[lane_kind].pop_front();
    return group * LANE_GROUP_SIZE + $urandom_range(LANE_GROUP_SIZE - 1);
  endfunction

  function automatic void count_lane_fault(input int lane_kind, input int lane);
    cov_lane_kind  = lane_kind;
    cov_lane_group = lane / LANE_GROUP_SIZE;
    lanes_cg.sample();
    lane_hits[lane_kind][lane/LANE_GROUP_SIZE]++;
  endfunction

  // one key switch at a time in each direction
  task automatic claim_switch(input int direction);
    while (deck_switching[direction]) @(posedge tb_otne.clk);
    deck_switching[direction] = 1;
  endtask

  task automatic wait_switch_seen(input int direction, input int seen, input int limit_cycles);
    longint start = tb_otne.cycle;
    while (switches_seen[direction] == seen && tb_otne.cycle - start < limit_cycles)
      @(posedge tb_otne.clk);
  endtask

  // The cut starts with the loads of a key switch early in an SMF, so the switch comes at the
  // start of the next SMF, and lasts until the line monitor sees it. An all-lane cut has reached
  // LOF by then and a one-lane cut keeps the receiver in recovery. A one-lane cut waits for LOF to
  // clear, because the lanes cannot align with one of them cut and LOF would then last over the
  // switch. The task runs without a fork, because Verilator shared the arguments of two calls
  // whose forks overlapped.
  task automatic cut_over_switch(input int number, input int direction, input int lane);
    int seen;
    longint start;
    longint held;
    string where;
    claim_switch(direction);
    if (lane >= 0) while (receiver_state[direction] == AT_LOF) @(posedge tb_otne.clk);
    while (channel_mfas(direction) % SMF_FRAMES > 3) @(posedge tb_otne.clk);
    seen = switches_seen[direction];
    where = lane < 0 ? "all lanes" : $sformatf("lane %0d", lane);
    report_fault(number, direction, {"cut on ", where, " from the key load until the switch"});
    for (int p = 0; p < LANES; p++) if (lane < 0 || p == lane) channel_cut(direction, p, 1);
    start = tb_otne.cycle;
    switch_key(direction == 0, 0, deck_slot[direction]);

    // at least 5 us, and no longer than 30 us once the transmitter has switched
    held = tb_otne.cycle - start;
    if (held < 5000 * 425 / 1000) repeat (5000 * 425 / 1000 - held) @(posedge tb_otne.clk);
    held = tb_otne.cycle - start;
    wait_switch_seen(direction, seen, held < 30000 * 425 / 1000 ? 30000 * 425 / 1000 - held : 0);
    for (int p = 0; p < LANES; p++) if (lane < 0 || p == lane) channel_cut(direction, p, 0);
    $display("campaign fault %0d: cut over after %.1f us", number, (tb_otne.cycle - start) / 425.0);
    deck_switching[direction] = 0;
  endtask

  // the last switch of a direction, once its receiver is back in Sync
  int sync_switches_done = 0;

  task automatic switch_in_sync(input int direction);
    int seen;
    claim_switch(direction);
    while (receiver_state[direction] != AT_SYNC) @(posedge tb_otne.clk);
    seen = switches_seen[direction];
    switch_key(direction == 0, 0, deck_slot[direction]);
    wait_switch_seen(direction, seen, 8 * CYCLES_PER_FRAME);
    deck_switching[direction] = 0;
    sync_switches_done++;
  endtask

  // one fault, run in its own thread
  task automatic campaign_fault(input int number, input int kind, input int direction);
    string what;
    bit receiver_is_a = direction == 1;
    int lane;
    cov_kind = kind;
    cov_direction = direction;
    faults_cg.sample();
    fault_hits[kind][direction]++;

    case (kind)
      FK_BITS: begin
        int frames = $urandom_range(4, 12);
        what = $sformatf("one bit in 20000 on every lane for %0d frames", frames);
        report_fault(number, direction, what);
        ber_faults[direction]++;
        channel_ber(direction, 20000);
        repeat (frames * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
        ber_faults[direction]--;
        if (ber_faults[direction] == 0) channel_ber(direction, 0);
      end
      FK_BURST: begin
        int bits = $urandom_range(200, 4000);
        lane = next_lane(0);
        count_lane_fault(0, lane);
        what = $sformatf("%0d-bit burst on lane %0d", bits, lane);
        report_fault(number, direction, what);
        if (direction == 0) tb_otne.u_ch_ab.burst(lane, bits);
        else tb_otne.u_ch_ba.burst(lane, bits);
      end
      FK_SLIP: begin
        int words = $urandom_range(1, 3);
        lane = next_lane(1);
        count_lane_fault(1, lane);

        // every lane keeps within 0 to 100 lane words, inside the deskew window of the others
        if ($urandom_range(1) && channel_skew(direction, lane) - words >= 0) words = -words;
        if (channel_skew(direction, lane) + words > 100) words = -words;
        what = $sformatf("slip of %0d lane words on lane %0d", words, lane);
        report_fault(number, direction, what);
        if (direction == 0) tb_otne.u_ch_ab.word_slip(lane, words);
        else tb_otne.u_ch_ba.word_slip(lane, words);
      end
      FK_CUT_LANE, FK_CUT_ALL: begin
        int hold_ns = $urandom_range(5000, 30000);
        bit all = kind == FK_CUT_ALL;
        string timing = "";
        lane = all ? -1 : next_lane(2);
        if (!all) count_lane_fault(2, lane);
        if (deck && (all || !deck_lane_cut_done[direction])) begin
          if (!all) deck_lane_cut_done[direction] = 1;
          cut_over_switch(number, direction, lane);
          faults_running--;
          return;
        end

        // The first all-lane cut of a direction starts at the next key load towards its receiver
        // and lasts 30 us, so that the switch which follows lands in LOF. Left to chance, few
        // seeds put a switch into the short LOF of a cut.
        if (all && !switch_cut_done[direction]) begin
          longint unsigned loaded[2];
          switch_cut_done[direction] = 1;
          hold_ns = 30000;
          foreach (loaded[slot]) loaded[slot] = monitor_start(direction, slot);
          while (monitor_start(direction, 0) == loaded[0] && monitor_start(direction, 1) == loaded[1])
            @(posedge tb_otne.clk);
          timing = ", from the key load before a switch";
        end
        what = $sformatf("cut of %.1f us on %s%s", hold_ns / 1000.0,
                         all ? "all lanes" : $sformatf("lane %0d", lane), timing);
        report_fault(number, direction, what);
        for (int p = 0; p < LANES; p++) if (all || p == lane) channel_cut(direction, p, 1);
        repeat (hold_ns * 425 / 1000) @(posedge tb_otne.clk);
        for (int p = 0; p < LANES; p++) if (all || p == lane) channel_cut(direction, p, 0);
      end
      FK_CODEWORD: begin
        int index;
        int byte_index;
        int frames = 1;
        int first_mfas;
        while (channel_flips_pending(direction)) @(posedge tb_otne.clk);

        // a tag byte of frame 0 or 1, or a header byte of one or both copies
        case ($urandom_range(2))
          0: begin
            index = $urandom_range(1);
            byte_index = $urandom_range(index ? 5 : 9);
            what = $sformatf("tag byte %0d", 10 * index + byte_index);
          end
          1: begin
            index = 14 + $urandom_range(1);
            byte_index = $urandom_range(8);
            what = $sformatf("header byte %0d in the copy of frame %0d", byte_index, index);
          end
          default: begin
            index = 14;
            frames = 2;
            byte_index = $urandom_range(8);
            what = $sformatf("header byte %0d in both copies", byte_index);
          end
        endcase
        plan_codeword(direction, SOH_POS[byte_index]);
        first_mfas = channel_mfas(direction) + 2;
        first_mfas = (first_mfas + ((index - first_mfas) % SMF_FRAMES + SMF_FRAMES) % SMF_FRAMES) & 8'hFF;
        if (direction == 0) tb_otne.u_ch_ab.arm_flips(first_mfas, frames);
        else tb_otne.u_ch_ba.arm_flips(first_mfas, frames);
        what = $sformatf("uncorrectable codeword over the %s at MFAS %02x", what, first_mfas);
        report_fault(number, direction, what);
        while (channel_flips_pending(direction)) @(posedge tb_otne.clk);
      end
      default: begin
        int buffer = (kind - FK_LRX_SINGLE) / 2;
        int double_error = (kind - FK_LRX_SINGLE) % 2;
        logic [31:0] bits;
        logic [31:0] status;
        bit is_a = kind == FK_STX_SINGLE || kind == FK_STX_DOUBLE ? !receiver_is_a : receiver_is_a;
        case (kind)
          FK_LRX_SINGLE: bits = tb_otne.u_apb_a.INJ_LRX_ECC_SINGLE;
          FK_LRX_DOUBLE: bits = tb_otne.u_apb_a.INJ_LRX_ECC_DOUBLE;
          FK_FDEC_SINGLE: bits = tb_otne.u_apb_a.INJ_FDEC_ECC_SINGLE;
          FK_FDEC_DOUBLE: bits = tb_otne.u_apb_a.INJ_FDEC_ECC_DOUBLE;
          FK_STX_SINGLE: bits = tb_otne.u_apb_a.INJ_STX_ECC_SINGLE;
          FK_STX_DOUBLE: bits = tb_otne.u_apb_a.INJ_STX_ECC_DOUBLE;
          FK_SRX_SINGLE: bits = tb_otne.u_apb_a.INJ_SRX_ECC_SINGLE;
          default: bits = tb_otne.u_apb_a.INJ_SRX_ECC_DOUBLE;
        endcase

        // the word hit leaves the transmitter as ODU-LCK, which its line monitor then allows
        if (kind == FK_STX_DOUBLE) begin
          if (is_a) tb_otne.u_mon_a.lck_words_allowed++;
          else tb_otne.u_mon_b.lck_words_allowed++;
        end
        read_status(is_a, status);
        what = $sformatf("%s error injected at %s, STATUS %08h", FAULT_NAME[kind], is_a ? "A" : "B",
                         status);
        report_fault(number, direction, what);
        inject_at(is_a, bits);
        ecc_injected[is_a ? 0 : 1][buffer][double_error]++;
      end
    endcase
    faults_running--;
  endtask

  function automatic void report_fault(input int number, input int direction, input string what);
    $display("campaign fault %0d at cycle %0d, %s: %s", number, tb_otne.cycle,
             direction_name(direction), what);
  endfunction

  // Lossy check of one client stream while the campaign runs. The scoreboard already passes
  // ODU-AIS and checks that exact frames come in order. A frame that differs is allowed where the
  // specification delivers it: in bytes passed as received (FAS, MFAS and ODU overhead outside the
  // AAD) with no condition, and in the payload or AAD only from an SMF that must then fail, which
  // the client sees as ODU-AIS in frames 2 to 15 of the next SMF.
  int lossy_frames[2] = '{0, 0};
  int lossy_exact[2] = '{0, 0};
  int lossy_overhead[2] = '{0, 0};
  int lossy_corrupt[2] = '{0, 0};
  int lossy_unknown[2] = '{0, 0};

  // byte classes of a delivered frame
  function automatic bit is_authenticated(input int pos);
    if (is_payload(pos)) return 1;
    foreach (AAD_POS[i]) if (AAD_POS[i] == pos) return 1;
    return 0;
  endfunction

  function automatic bit is_generated(input int pos);
    return pos == 5 || (pos >= SM_TTI_POS && pos < 14) || is_soh(pos) || is_parity(pos);
  endfunction

  // frames are counted at the client port as the scoreboard takes them, and read from the
  // scoreboard's buffer half a cycle after their last word
  task automatic watch_client(input int direction);
    int word = -1;
    int count = 0;
    int ais_from[$];
    int ais_to[$];
    int position = -1;
    int last_serial = -1;
    int last_count = -1;
    byte unsigned rx[];
    byte unsigned exp[];
    kd_store store = get_stream(direction);
    while (campaign_running) begin
      bit valid;
      bit sof;
      @(posedge tb_otne.clk);
      valid = direction == 0 ? tb_otne.b_client_rx_valid : tb_otne.a_client_rx_valid;
      sof = direction == 0 ? tb_otne.b_client_rx_sof : tb_otne.a_client_rx_sof;
      if (!valid) continue;
      if (sof) word = 0;
      if (word < 0) continue;
      word++;
      if (word < FRAME_WORDS) continue;
      word = 0;
      @(negedge tb_otne.clk);
      count++;
      rx = direction == 0 ? tb_otne.u_sb_ab.rx : tb_otne.u_sb_ba.rx;
      while (ais_to.size() > 0 && ais_to[0] < count) begin
        void'(ais_from.pop_front());
        void'(ais_to.pop_front());
      end

      if (is_filled(rx, 8'hFF)) begin
        position = rx[MFAS_POS] % SMF_FRAMES;
        continue;
      end
      lossy_frames[direction]++;
      if (ais_to.size() > 0 && ais_from[0] <= count)
        fail($sformatf(
             "%s client frame MFAS %02x at cycle %0d is not ODU-AIS, though the SMF before it delivered a corrupted frame",
             direction_name(direction),
             rx[MFAS_POS],
             tb_otne.cycle
             ));

      // the source by serial, or by position after the last known frame
      begin
        int serial = get_serial(rx);
        bit known = rx[STREAM_POS] == 8'hA0 + direction && store.frames.exists(serial);
        bit overhead_only = 1;
        bit differs = 0;
        if (!known) begin
          lossy_unknown[direction]++;
          if (last_serial >= 0) serial = last_serial + count - last_count;
        end
        if (!store.frames.exists(serial)) begin
          overhead_only = 0;
          differs = 1;
          position = (position + 1) % SMF_FRAMES;
        end else begin
          expected_rx(store.frames[serial].b, exp);
          get_gcc_path(direction).expect_rx(exp, rx);
          position = store.frames[serial].b[MFAS_POS] % SMF_FRAMES;
          for (int i = 0; i < FRAME_BYTES; i++) begin
            if (rx[i] == exp[i]) continue;
            differs = 1;
            if (is_generated(i)) begin
              fail($sformatf(
                   "%s client frame serial %0d byte %0d (row %0d column %0d) is %02x, the block sets it to %02x",
                   direction_name(direction),
                   serial,
                   i,
                   i / ROW_BYTES + 1,
                   i % ROW_BYTES + 1,
                   rx[i],
                   exp[i]
                   ));
              break;
            end
            if (is_authenticated(i)) overhead_only = 0;
          end
        end
        if (!differs) begin
          lossy_exact[direction]++;
        end else if (overhead_only) begin
          lossy_overhead[direction]++;
        end else begin
          lossy_corrupt[direction]++;
          ais_from.push_back(count + SMF_FRAMES - position + 2);
          ais_to.push_back(count + SMF_FRAMES - position + 15);
        end
        if (known) begin
          if (serial <= last_serial)
            fail($sformatf(
                 "%s client frame serial %0d delivered after serial %0d",
                 direction_name(direction),
                 serial,
                 last_serial
                 ));
          last_serial = serial;
          last_count  = count;
        end
      end
    end
  endtask

  // receiver state once a frame, and the switches as they reach the receiver
  task automatic watch_receiver(input int direction);
    logic [31:0] status;
    while (campaign_running) begin
      read_status(direction == 1, status);
      if (status[tb_otne.u_apb_a.ST_LOF]) receiver_state[direction] = AT_LOF;
      else if (!status[tb_otne.u_apb_a.ST_LANE_ALIGN] || status[tb_otne.u_apb_a.ST_OOF] ||
               status[tb_otne.u_apb_a.ST_OOM] ||
               status[tb_otne.u_apb_a.ST_RX_STATE+:2] != RX_STATE_SYNC)
        receiver_state[direction] = AT_RECOVERY;
      else receiver_state[direction] = AT_SYNC;
      repeat (CYCLES_PER_FRAME / 4) @(posedge tb_otne.clk);
    end
  endtask

  // a switch is seen when the line monitor starts an SMF under the other slot
  task automatic watch_switches(input int direction);
    int seen = 0;
    int slot = -1;
    while (campaign_running) begin
      int frames;
      int mfas;
      int header_slot;
      bit header_valid;
      @(posedge tb_otne.clk);
      frames = direction == 0 ? tb_otne.u_mon_a.frames_seen : tb_otne.u_mon_b.frames_seen;
      if (frames == seen) continue;
      seen = frames;
      mfas = direction == 0 ? tb_otne.u_mon_a.prev_mfas : tb_otne.u_mon_b.prev_mfas;
      header_slot = direction == 0 ? tb_otne.u_mon_a.cur_hdr[0] & 1 : tb_otne.u_mon_b.cur_hdr[0] & 1;
      header_valid = direction == 0 ? tb_otne.u_mon_a.cur_hdr_valid : tb_otne.u_mon_b.cur_hdr_valid;
      if (mfas % SMF_FRAMES != 0 || !header_valid) continue;
      if (slot >= 0 && header_slot != slot) begin
        switches_seen[direction]++;
        cov_switch_direction = direction;
        cov_switch_state = receiver_state[direction];
        switches_cg.sample();
        switch_hits[direction][receiver_state[direction]]++;
        $display("campaign: %s switches to slot %0d at cycle %0d, receiver in %s", direction_name(
                 direction), header_slot, tb_otne.cycle, SWITCH_STATE_NAME[receiver_state[direction]]);
      end
      slot = header_slot;
    end
  endtask

  // two passing verdicts at the receiver of a direction, the first of which may belong to an SMF
  // that ended before the fault
  task automatic wait_two_passes(input int direction, input longint since, input int limit,
                                 output real frames);
    int unsigned start;
    int unsigned now;
    frames = -1;
    read_counter(direction == 1, "VERD_PASS", start);
    while (tb_otne.cycle - since < longint'(limit) * CYCLES_PER_FRAME) begin
      read_counter(direction == 1, "VERD_PASS", now);
      if (now >= start + 2) begin
        frames = real'(tb_otne.cycle - since) / CYCLES_PER_FRAME;
        return;
      end
    end
  endtask

  task automatic fault_campaign();
    int plan_kind[$];
    int plan_direction[$];
    real frames[2];
    longint last_end;
    logic [31:0] status;

    deck = $test$plusargs("DECK");
    deck_slot = '{tx_slot_ab, tx_slot_ba};

    // every kind once in each direction, the faults of one lane twice, the rest drawn at random
    for (int d = 0; d < 2; d++)
    for (int k = 0; k < FAULT_KINDS; k++) begin
      int copies = k == FK_BURST || k == FK_SLIP || k == FK_CUT_LANE ? 2 : 1;
      repeat (copies) begin
        plan_kind.push_back(k);
        plan_direction.push_back(d);
      end
    end
    if (campaign_faults < plan_kind.size())
      fail($sformatf("%0d faults asked, the campaign needs %0d to hit every bin", campaign_faults,
                     plan_kind.size()));
    while (plan_kind.size() < campaign_faults) begin
      plan_kind.push_back($urandom_range(FAULT_KINDS - 1));
      plan_direction.push_back($urandom_range(1));
    end
    for (int i = plan_kind.size() - 1; i > 0; i--) begin
      int j = $urandom_range(i);
      int kind = plan_kind[i];
      int direction = plan_direction[i];
      plan_kind[i] = plan_kind[j];
      plan_direction[i] = plan_direction[j];
      plan_kind[j] = kind;
      plan_direction[j] = direction;
    end

    // lossy in both directions from here, keys rotating at both ends
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_sb_ba.disarm();
    tb_otne.u_mon_a.disarm();
    tb_otne.u_mon_b.disarm();
    tb_otne.u_mon_a.expect_slot = -1;
    tb_otne.u_mon_b.expect_slot = -1;
    campaign_running = 1;
    switches = deck ? 0 : 1000;
    fork
      kex_campaign_start();
    join_none
    fork
      rotate_keys(1, 36);
      rotate_keys(0, 44);
      watch_client(0);
      watch_client(1);
      watch_receiver(0);
      watch_receiver(1);
      watch_switches(0);
      watch_switches(1);
    join_none

    foreach (plan_kind[n]) begin
      int number = n + 1;
      int kind = plan_kind[n];
      int direction = plan_direction[n];
      if (deck) repeat (GAP_MIN_NS * 425 / 1000) @(posedge tb_otne.clk);
      else repeat ($urandom_range(GAP_MIN_NS, GAP_MAX_NS) * 425 / 1000) @(posedge tb_otne.clk);
      faults_running++;
      fork
        campaign_fault(number, kind, direction);
      join_none
    end
    wait (faults_running == 0);
    last_end = tb_otne.cycle;
    switches = 0;
    if (deck) begin
      $display("campaign: last fault over at cycle %0d, one more key switch each way in Sync",
               last_end);
      fork
        switch_in_sync(0);
        switch_in_sync(1);
      join_none
    end else begin
      $display("campaign: last fault over at cycle %0d, key rotation stops after its current switch",
               last_end);
    end

    // both directions back to Sync with passing verdicts, then exact again
    fork
      wait_two_passes(0, last_end, 96, frames[0]);
      wait_two_passes(1, last_end, 96, frames[1]);
    join
    for (int d = 0; d < 2; d++)
    if (frames[d] < 0)
      fail($sformatf("no two passing verdicts %s within 96 frames after the last fault",
                     direction_name(d)));
    wait (rotations_done == 2);
    if (deck) wait (sync_switches_done == 2);
    $display("campaign: ODU-LCK words left unseen by the line monitors, A %0d, B %0d",
             tb_otne.u_mon_a.lck_words_allowed, tb_otne.u_mon_b.lck_words_allowed);
    tb_otne.u_mon_a.lck_words_allowed = 0;
    tb_otne.u_mon_b.lck_words_allowed = 0;
    tb_otne.u_sb_ab.arm_strict();
    tb_otne.u_sb_ba.arm_strict();
    tb_otne.u_mon_a.arm_strict();
    tb_otne.u_mon_b.arm_strict();
    repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    campaign_running = 0;
    if (!tb_otne.u_sb_ab.strict) fail("B's client is not exact again after the campaign");
    if (!tb_otne.u_sb_ba.strict) fail("A's client is not exact again after the campaign");
    for (int d = 0; d < 2; d++) begin
      read_status(d == 1, status);
      if (status[tb_otne.u_apb_a.ST_RX_STATE+:2] != RX_STATE_SYNC || !status[0] || status[4:1] != 0)
        fail($sformatf("%s receiver STATUS %08h after the campaign, Sync and aligned expected",
                       direction_name(d), status));
    end

    // SECDED counts against the injections since the window opened
    fork
      tb_otne.u_apb_a.snapshot(0);
      tb_otne.u_apb_b.snapshot(0);
    join
    for (int end_index = 0; end_index < 2; end_index++)
    for (int buffer = 0; buffer < ECC_BUFFERS; buffer++)
    for (int double_error = 0; double_error < 2; double_error++) begin
      string name = ECC_COUNTER[buffer][double_error];
      int unsigned value = end_index == 0 ? tb_otne.u_apb_a.count(name) : tb_otne.u_apb_b.count(name);
      if (value != ecc_injected[end_index][buffer][double_error])
        fail($sformatf("instance %s CNT_%s is %0d after %0d injections", end_index ? "B" : "A",
                       name, value, ecc_injected[end_index][buffer][double_error]));
    end
    kex_campaign_end();
    $display("instance A counters over the campaign:%s", tb_otne.u_apb_a.counters_text());
    $display("instance B counters over the campaign:%s", tb_otne.u_apb_b.counters_text());
    report_campaign(frames);
  endtask

  function automatic string padded(input string text);
    while (text.len() < 22) text = {text, " "};
    return text;
  endfunction

  // coverage counted here, because the simulator's coverage query is not portable
  function automatic void report_campaign(input real frames[2]);
    int empty = 0;
    string text;
    $display("KD-CAMPAIGN-COVER fault kind by direction (A to B, B to A):");
    for (int k = 0; k < FAULT_KINDS; k++) begin
      $display("  %s %3d %3d", padded(FAULT_NAME[k]), fault_hits[k][0], fault_hits[k][1]);
      for (int d = 0; d < 2; d++) if (fault_hits[k][d] == 0) empty++;
    end
    $display("KD-CAMPAIGN-COVER fault kind by lane quarter (lanes 0-4, 5-9, 10-14, 15-19):");
    for (int k = 0; k < LANE_KINDS; k++) begin
      text = "";
      for (int g = 0; g < LANE_GROUPS; g++) begin
        text = {text, $sformatf(" %3d", lane_hits[k][g])};
        if (lane_hits[k][g] == 0) empty++;
      end
      $display("  %s%s", padded(FAULT_NAME[FK_BURST+k]), text);
    end
    $display("KD-CAMPAIGN-COVER key switches by receiver state (sync, recovery, LOF):");
    for (int d = 0; d < 2; d++) begin
      $display("  %s %3d %3d %3d", padded(direction_name(d)), switch_hits[d][AT_SYNC],
               switch_hits[d][AT_RECOVERY], switch_hits[d][AT_LOF]);
    end
    if (deck) begin
      foreach (switch_hits[d, state]) if (switch_hits[d][state] == 0) empty++;
    end else begin
      if (switch_hits[0][AT_LOF] + switch_hits[1][AT_LOF] == 0) empty++;
      if (switch_hits[0][AT_RECOVERY] + switch_hits[1][AT_RECOVERY] == 0) empty++;
    end
    if (empty > 0) fail($sformatf("%0d coverage bins of the campaign are empty", empty));
    for (int d = 0; d < 2; d++)
    $display(
        "campaign %s client: %0d frames other than ODU-AIS, %0d exact, %0d with errors only in overhead passed as received, %0d corrupted in an SMF that then failed, %0d without a readable serial",
        direction_name(d), lossy_frames[d], lossy_exact[d], lossy_overhead[d], lossy_corrupt[d],
        lossy_unknown[d]);
    $display(
        "KD-CAMPAIGN %0d faults over both directions, two passes after the last fault in %.1f frames (A to B) and %.1f (B to A)",
        campaign_faults, frames[0], frames[1]);
  endfunction
