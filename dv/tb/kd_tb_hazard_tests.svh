// Slot drain, key table order, delay buffer errors after a break, slips at full line rate

  bit hazard_run = 0;
  int hazard_checks = 0;

  function automatic void check(input bit ok, input string msg);
    hazard_checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic void check_moved(input bit is_a, input string name, input int unsigned low,
                                      input int unsigned high);
    hazard_checks++;
    expect_moved(is_a, name, low, high);
  endfunction

  task automatic apb_wait_status(input bit is_a, input logic [31:0] mask, input logic [31:0] want,
                                 input int timeout, input string what);
    if (is_a) tb_otne.u_apb_a.wait_status(mask, want, timeout, what);
    else tb_otne.u_apb_b.wait_status(mask, want, timeout, what);
  endtask

  // a CMD write on its own, with its pslverr, and STATUS right after it
  task automatic raw_command(input bit is_a, input logic [31:0] value, output bit refused,
                             output logic [31:0] status);
    logic [31:0] unused;
    if (is_a) tb_otne.u_apb_a.transfer(1, tb_otne.u_apb_a.CMD, value, unused, refused);
    else tb_otne.u_apb_b.transfer(1, tb_otne.u_apb_b.CMD, value, unused, refused);
    apb_read(is_a, tb_otne.u_apb_a.STATUS, status);
  endtask

  task automatic stage_load(input bit is_a, input logic [255:0] key, input longint unsigned value);
    for (int i = 0; i < 8; i++) apb_write(is_a, tb_otne.u_apb_a.KEY0 + 4 * i, key[255-32*i-:32]);
    apb_write(is_a, tb_otne.u_apb_a.LOAD_CTR_LO, value[31:0]);
    apb_write(is_a, tb_otne.u_apb_a.LOAD_CTR_HI, value[63:32]);
  endtask

  function automatic logic [31:0] key_load_command(input int direction, input int slot);
    return tb_otne.u_apb_a.CMD_KEY_LOAD | (direction << tb_otne.u_apb_a.CMD_KEY_DIR) |
        (slot << tb_otne.u_apb_a.CMD_KEY_SLOT);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // loads of the outgoing transmit slot

  // SMF frames in which the outgoing slot is still in use: 13 to 15 of its last SMF, then the two
  // tag frames of the next one
  localparam int DRAIN_FRAMES[5] = '{13, 14, 15, 0, 1};

  // The last tag bytes leave in word 306 of frame 1, which reaches the line in the lane word
  // group 304 to 311. A load must be refused before that group's first lane word less the
  // transmit latency limit, and taken within 60 lane words of its last one, which covers the
  // status lag, one attempt and the line's own delay.
  localparam int TAG_END_WORD = 306;
  localparam int TAG_END_EARLIEST = 304 - 120;
  localparam int TAG_END_LATEST = 311 + 60;

  // middle of frame phase on A's line, well clear of the frame edges and the status lag
  task automatic wait_mid_frame_a(input int phase);
    int words = 0;
    wait_phase_a(phase);
    while (words < FRAME_WORDS / 2) begin
      @(posedge tb_otne.clk);
      if (tb_otne.a_line_tx_valid) words++;
    end
  endtask

  // frame and lane word on A's line at this moment
  function automatic int line_position_a();
    return ((tb_otne.u_mon_a.prev_mfas + 1) % SMF_FRAMES) * FRAME_WORDS + tb_otne.u_mon_a.lane_word;
  endfunction

  // The refusal must look exactly like that of a load of the active slot: pslverr, the staging
  // kept and no command in flight.
  function automatic bit refusal_matches(input bit refused, input logic [31:0] status,
                                         input bit reference_refused,
                                         input logic [31:0] reference_status);
    return refused == reference_refused && status[31:24] == reference_status[31:24] &&
        status[tb_otne.u_apb_a.ST_CMD_BUSY] == reference_status[tb_otne.u_apb_a.ST_CMD_BUSY];
  endfunction

  task automatic drain_case(input int first_frame);
    logic [255:0] key = random_key();
    longint unsigned start = {1'b0, 31'($urandom()), 32'($urandom())} + 1;
    logic [31:0] busy = (32'h1 << tb_otne.u_apb_a.ST_CMD_BUSY) |
        (32'h1 << tb_otne.u_apb_a.ST_TX_KEY_BUSY);
    logic [31:0] reference_status;
    logic [31:0] status;
    logic [31:0] previous;
    bit reference_refused;
    bit refused = 1;
    bit next_smf;
    int frame;
    int position;
    int last_refused = -1;
    int strict_ab = tb_otne.u_sb_ab.strict_frames;
    int smf_a = tb_otne.u_mon_a.smf_strict;
    string where;

    take_baselines();
    stage_load(1, key, start);
    tb_otne.u_apb_a.wait_status(busy, 0, 1000, "no command or key load in flight");

    // the reference refusal, slot 0 active and ready
    wait_mid_frame_a(2);
    raw_command(1, key_load_command(0, 0), reference_refused, reference_status);
    check(reference_refused && reference_status[31:24] == 8'hFF &&
              !reference_status[tb_otne.u_apb_a.ST_CMD_BUSY] &&
              !reference_status[tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE] &&
              !reference_status[tb_otne.u_apb_a.ST_TX_SLOT_DRAIN],
          $sformatf("load of the active slot 0: pslverr %0d STATUS %08h, expected a refusal with the staging kept",
                    reference_refused, reference_status));

    // this SMF is the last under slot 0
    tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL, ctrl_base | (1 << tb_otne.u_apb_a.CTRL_TX_SLOT));
    $display("slot drain case %0d: A switches to slot 1 at cycle %0d", first_frame, tb_otne.cycle);

    // one try in the middle of each frame through the two tag frames
    frame = first_frame;
    next_smf = first_frame < 13;
    while (refused && !(next_smf && frame > 1)) begin
      wait_mid_frame_a(frame);
      position = line_position_a();
      raw_command(1, key_load_command(0, 0), refused, status);
      where = $sformatf("frame %0d of the %s", frame,
                        next_smf ? "first SMF under slot 1" : "last SMF under slot 0");
      $display("slot drain case %0d: load of slot 0 in %s at cycle %0d: pslverr %0d, STATUS %08h",
               first_frame, where, tb_otne.cycle, refused, status);
      check(refusal_matches(refused, status, reference_refused, reference_status),
            $sformatf("load of slot 0 in %s: pslverr %0d STATUS %08h, a load of the active slot gave pslverr %0d STATUS %08h",
                      where, refused, status, reference_refused, reference_status));
      check(status[tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE] == (next_smf || frame >= 14),
            $sformatf("STATUS %08h in %s, TX_SLOT_ACTIVE should turn in frame 14", status, where));
      check(status[tb_otne.u_apb_a.ST_TX_SLOT_DRAIN] == (next_smf || frame >= 14),
            $sformatf("STATUS %08h in %s, TX_SLOT_DRAIN should be set from frame 14 on", status,
                      where));
      frame = (frame + 1) % SMF_FRAMES;
      if (frame == 0) next_smf = 1;
    end

    // back to back from the middle of frame 1 until a load is taken
    previous = status;
    for (int attempt = 0; refused && attempt < 64; attempt++) begin
      position = line_position_a();
      raw_command(1, key_load_command(0, 0), refused, status);
      if (refused) begin
        last_refused = position;
        check(previous[tb_otne.u_apb_a.ST_TX_SLOT_DRAIN] &&
                  refusal_matches(refused, status, reference_refused, reference_status),
              $sformatf("load of slot 0 at line word %0d refused with STATUS %08h before it and %08h after",
                        position, previous, status));
      end
      previous = status;
    end
    $display("slot drain case %0d: slot 0 taken at line word %0d of frame %0d, %s (tag ends in word %0d of frame 1)",
             first_frame, position % FRAME_WORDS, position / FRAME_WORDS, last_refused < 0 ?
                 "no back-to-back try refused" : $sformatf(
                 "last refusal at word %0d of frame %0d", last_refused % FRAME_WORDS,
                 last_refused / FRAME_WORDS), TAG_END_WORD);
    check(!refused, $sformatf("slot drain case %0d: slot 0 never loadable again", first_frame));
    check(status[31:24] == 0, $sformatf("STATUS %08h after the load was taken, staging should be clear",
                                        status));
    check(position >= FRAME_WORDS + TAG_END_EARLIEST && position <= FRAME_WORDS + TAG_END_LATEST,
          $sformatf("slot 0 loadable again at line word %0d of frame %0d, the tag ends in word %0d of frame 1",
                    position % FRAME_WORDS, position / FRAME_WORDS, TAG_END_WORD));
    if (refused) begin
      tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL, ctrl_base);
      return;
    end

    // the line monitor takes the new key now that the last SMF under the old one is checked
    tb_otne.u_mon_a.set_key(0, key, start);
    tb_otne.u_apb_a.wait_status((32'h1 << tb_otne.u_apb_a.ST_TX_KEY_BUSY) |
                                    (32'h1 << tb_otne.u_apb_a.ST_TX_SLOT_READY), 32'h1 <<
                                    tb_otne.u_apb_a.ST_TX_SLOT_READY, 2000, "transmit slot 0 ready");

    // B reloads its slot 0 only after the verdict on the last SMF under it
    repeat (2 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    tb_otne.u_mon_a.load_far_key(0, key, start - 1);
    tb_otne.u_apb_b.load_key(1, 0, key, start - 1);
    tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL, ctrl_base);
    tb_otne.u_apb_a.wait_status(1 << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE, 0, 20000,
                                "transmit slot 0 active again");
    repeat (4 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);

    read_moves();
    check_moved(0, "VERD_PASS", 2, 100);
    check_moved(0, "VERD_MISMATCH", 0, 0);
    check_moved(0, "VERD_NOKEY", 0, 0);
    check_moved(0, "VERD_REPLAY", 0, 0);
    check_moved(0, "VERD_LOST", 0, 0);
    check_moved(1, "TX_BREAK", 0, 0);
    check(tb_otne.u_sb_ab.strict && tb_otne.u_sb_ab.strict_frames > strict_ab + 16,
          $sformatf("B's client not exact through slot drain case %0d", first_frame));
    check(tb_otne.u_mon_a.strict && tb_otne.u_mon_a.smf_strict > smf_a,
          $sformatf("A's line SMFs not checked through slot drain case %0d", first_frame));
  endtask

  task automatic slot_drain();
    logic [255:0] key = random_key();
    longint unsigned start = {1'b0, 31'($urandom()), 32'($urandom())} + 1;

    // slot 1 ready at both ends, A still on slot 0
    tb_otne.u_mon_a.expect_slot = -1;
    tb_otne.u_mon_a.set_key(1, key, start);
    tb_otne.u_mon_a.load_far_key(1, key, start - 1);
    tb_otne.u_apb_b.load_key(1, 1, key, start - 1);
    tb_otne.u_apb_a.load_key(0, 1, key, start);
    foreach (DRAIN_FRAMES[n]) drain_case(DRAIN_FRAMES[n]);
  endtask

  // ---------------------------------------------------------------------------------------------
  // hash key tables under back-to-back loads of slot 0

  // latest ready of a slot after the load pulse of its own last load, in clk cycles (register map)
  localparam int SLOT_READY_BOUND = 1650;

  // We time from the CMD write, which is a few cycles ahead of the load pulse, and see ready up
  // to three pclk cycles late plus one write and one read apart, so about 45 cycles are added.
  localparam int READY_POLL_SLACK = 50;

  // one table of powers, which a reload of slot 0 must outpace to starve slot 1
  localparam int TABLE_CYCLES = 780;

  logic [255:0] second_key_ab;
  logic [255:0] second_key_ba;
  longint unsigned second_start_ab;
  longint unsigned second_start_ba;

  // Load slot 0, then slot 1, then slot 0 again and again until twice the bound has passed, the
  // last time with the real key. STATUS is read between all writes to time slot 1's ready.
  task automatic table_race(input bit is_a, input int direction, input logic [255:0] key0,
                            input longint unsigned value0, input logic [255:0] key1,
                            input longint unsigned value1);
    string name = $sformatf("%s %s", is_a ? "A" : "B", direction ? "receive" : "transmit");
    int busy_bit = direction ? tb_otne.u_apb_a.ST_RX_KEY_BUSY : tb_otne.u_apb_a.ST_TX_KEY_BUSY;
    int ready_bit = direction ? tb_otne.u_apb_a.ST_RX_SLOT_READY : tb_otne.u_apb_a.ST_TX_SLOT_READY;
    logic [31:0] busy = (32'h1 << busy_bit) | (32'h1 << tb_otne.u_apb_a.ST_CMD_BUSY);
    logic [31:0] status;
    longint loaded_1 = -1;
    longint ready_1 = -1;
    longint last_load_0 = -1;
    longint widest_gap = 0;
    int drops = 0;
    int reloads = 0;
    bit refused;
    bit finished = 0;

    for (int step = 0; !finished; step++) begin
      int slot = step == 1;
      bit last = step >= 2 && tb_otne.cycle - loaded_1 >= 2 * SLOT_READY_BOUND;
      logic [255:0] key = slot ? key1 : (last ? key0 : random_key());
      longint unsigned value = slot ? value1 : (last ? value0 : longint'($urandom()) + 1);
      for (int i = 0; i < 11; i++) begin
        if (i < 8) apb_write(is_a, tb_otne.u_apb_a.KEY0 + 4 * i, key[255-32*i-:32]);
        else if (i == 8) apb_write(is_a, tb_otne.u_apb_a.LOAD_CTR_LO, value[31:0]);
        else if (i == 9) apb_write(is_a, tb_otne.u_apb_a.LOAD_CTR_HI, value[63:32]);
        do begin
          apb_read(is_a, tb_otne.u_apb_a.STATUS, status);
          if (loaded_1 >= 0 && status[ready_bit+1] && ready_1 < 0) ready_1 = tb_otne.cycle;
          if (ready_1 >= 0 && !status[ready_bit+1]) drops++;
        end while (i == 10 && (status & busy) != 0);
      end
      raw_command(is_a, key_load_command(direction, slot), refused, status);
      check(!refused, $sformatf("%s load %0d of slot %0d refused (STATUS %08h)", name, step, slot,
                                status));
      if (slot) loaded_1 = tb_otne.cycle;
      else begin
        if (last_load_0 >= 0 && tb_otne.cycle - last_load_0 > widest_gap)
          widest_gap = tb_otne.cycle - last_load_0;
        last_load_0 = tb_otne.cycle;
        if (step >= 2) reloads++;
      end
      finished = last;
    end

    while (ready_1 < 0 && tb_otne.cycle - loaded_1 < 8 * SLOT_READY_BOUND) begin
      apb_read(is_a, tb_otne.u_apb_a.STATUS, status);
      if (status[ready_bit+1]) ready_1 = tb_otne.cycle;
    end
    apb_wait_status(is_a, (32'h1 << busy_bit) | (32'h3 << ready_bit), 32'h3 << ready_bit, 2000,
                    $sformatf("%s slots ready after the race", name));
    $display("%s: slot 1 ready %0d cycles after its load, %0d reloads of slot 0, widest gap %0d cycles, ready dropped in %0d reads",
             name, ready_1 < 0 ? -1 : ready_1 - loaded_1, reloads, widest_gap, drops);
    check(widest_gap < TABLE_CYCLES,
          $sformatf("%s: slot 0 reloads %0d cycles apart, slower than one table", name, widest_gap));
    check(ready_1 >= 0 && ready_1 - loaded_1 <= SLOT_READY_BOUND + READY_POLL_SLACK,
          $sformatf("%s: slot 1 ready %0d cycles after its load under slot 0 reloads, bound %0d",
                    name, ready_1 < 0 ? -1 : ready_1 - loaded_1, SLOT_READY_BOUND));
    check(drops == 0, $sformatf("%s: slot 1 read not ready %0d times after it was ready", name,
                                drops));
  endtask

  task automatic table_configure(input bit is_a);
    logic [31:0] id;
    ctrl_base = (1 << tb_otne.u_apb_a.CTRL_FEC_CORR_EN) | (1 << tb_otne.u_apb_a.CTRL_SECURE) |
        (1 << tb_otne.u_apb_a.CTRL_AIS_ON_FAIL);
    apb_read(is_a, tb_otne.u_apb_a.ID, id);
    check(id == 32'h4B444F54, $sformatf("instance %s ID reads %08h", is_a ? "A" : "B", id));
    if (is_a) begin
      tb_otne.u_apb_a.configure(ctrl_base, 4, aid_ab, aid_ba);
      table_race(1, 0, key_ab, start_ab, second_key_ab, second_start_ab);
      table_race(1, 1, key_ba, start_ba - 1, second_key_ba, second_start_ba - 1);
    end else begin
      tb_otne.u_apb_b.configure(ctrl_base, 4, aid_ba, aid_ab);
      table_race(0, 0, key_ba, start_ba, second_key_ba, second_start_ba);
      table_race(0, 1, key_ab, start_ab - 1, second_key_ab, second_start_ab - 1);
    end
  endtask

  task automatic table_keys_setup();
    second_key_ab = random_key();
    second_key_ba = random_key();
    second_start_ab = {1'b0, 31'($urandom()), 32'($urandom())} + 1;
    second_start_ba = {1'b0, 31'($urandom()), 32'($urandom())} + 1;
    tb_otne.u_mon_a.set_key(1, second_key_ab, second_start_ab);
    tb_otne.u_mon_b.set_key(1, second_key_ba, second_start_ba);
    tb_otne.u_mon_a.load_far_key(1, second_key_ab, second_start_ab - 1);
    tb_otne.u_mon_b.load_far_key(1, second_key_ba, second_start_ba - 1);
    tb_otne.u_mon_a.expect_slot = -1;
    tb_otne.u_mon_b.expect_slot = -1;
  endtask

  // both ends move to slot 1, whose tables were made last
  task automatic table_switch();
    logic [31:0] status_a;
    logic [31:0] status_b;
    take_baselines();
    fork
      begin
        tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL, ctrl_base | (1 << tb_otne.u_apb_a.CTRL_TX_SLOT));
        tb_otne.u_apb_a.wait_status(1 << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE,
                                    1 << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE, 20000, "A on slot 1");
      end
      begin
        tb_otne.u_apb_b.write(tb_otne.u_apb_b.CTRL, ctrl_base | (1 << tb_otne.u_apb_b.CTRL_TX_SLOT));
        tb_otne.u_apb_b.wait_status(1 << tb_otne.u_apb_b.ST_TX_SLOT_ACTIVE,
                                    1 << tb_otne.u_apb_b.ST_TX_SLOT_ACTIVE, 20000, "B on slot 1");
      end
    join
    repeat (3 * SMF_FRAMES * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    fork
      tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, status_a);
      tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status_b);
    join
    read_moves();
    for (int n = 0; n < 2; n++) begin
      check_moved(n, "VERD_PASS", 2, 100);
      check_moved(n, "VERD_MISMATCH", 0, 0);
      check_moved(n, "VERD_NOKEY", 0, 0);
      check_moved(n, "VERD_REPLAY", 0, 0);
      check_moved(n, "VERD_LOST", 0, 0);
    end
    check(status_a[11] && status_b[11],
          $sformatf("receive slot not 1 after the switch (STATUS A %08h, B %08h)", status_a,
                    status_b));
    check(tb_otne.u_mon_a.ctr_seen[1] && tb_otne.u_mon_b.ctr_seen[1] &&
              tb_otne.u_mon_a.smf_strict >= 2 && tb_otne.u_mon_b.smf_strict >= 2,
          "the lines carried no checked SMF under slot 1");
  endtask

  // ---------------------------------------------------------------------------------------------
  // double error in the security delay buffer on the first word after a break

  // longer than the transmit latency limit, so no word of A is in flight
  localparam int DRAIN_CYCLES = 160;

  // A's client stops at the break, the injection is armed with nothing in flight, and the first
  // word written into the buffer after the release is the first word after the break. The lone
  // sof leaves the grid where it is, so any grid move at the far end comes from the injection.
  task automatic transmit_break_injection(input bit by_sof);
    string what = by_sof ? "misplaced sof" : "client MFAS jump";
    int grid_a = tb_otne.u_mon_a.grid_losses;
    int grid_b = tb_otne.u_mon_b.grid_losses;
    int sof_word = $urandom_range(1, FRAME_WORDS - 1);
    int in_flight = 0;
    int jump_to;
    logic [31:0] alarm;
    longint hit;

    take_baselines();
    tb_otne.u_apb_b.write(tb_otne.u_apb_b.ALARM, 32'hFFFFFFFF);
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_mon_a.disarm();
    tb_otne.u_mon_b.disarm();
    tb_otne.u_mon_a.lck_words_allowed = 1;
    if (by_sof) begin
      while (tb_otne.u_gen_a.current.b[MFAS_POS] % SMF_FRAMES != 4) @(posedge tb_otne.clk);
      while (tb_otne.u_gen_a.current.b[MFAS_POS] % SMF_FRAMES != 5) @(posedge tb_otne.clk);
      tb_otne.u_gen_a.hold_at_word = sof_word;
      tb_otne.u_gen_a.extra_sof_at_word = sof_word;
      what = $sformatf("%s on word %0d of frame 5", what, sof_word);
    end else begin
      while (tb_otne.u_gen_a.current.b[MFAS_POS] % SMF_FRAMES != 7) @(posedge tb_otne.clk);
      jump_to = (tb_otne.u_gen_a.source.mfas + 32 + 3) & 8'hFF;
      tb_otne.u_gen_a.source.mfas = jump_to;
      tb_otne.u_gen_a.hold_at_word = 0;
    end
    wait (tb_otne.u_gen_a.holding);
    repeat (DRAIN_CYCLES) @(posedge tb_otne.clk);
    fork
      begin
        tb_otne.u_apb_a.inject(tb_otne.u_apb_a.INJ_STX_ECC_DOUBLE);
        tb_otne.u_gen_a.hold_at_word = -1;
      end
      while (tb_otne.u_gen_a.hold_at_word >= 0) begin
        @(posedge tb_otne.clk);
        in_flight += tb_otne.a_line_tx_valid;
      end
    join
    hit = tb_otne.cycle;
    check(in_flight == 0, $sformatf("%0d words left A while its client held before the %s",
                                    in_flight, what));
    $display("double error armed in A's transmit delay buffer for the first word after the %s, released at cycle %0d",
             what, hit);

    close_window_ab(hit, 96, what);
    repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    read_moves();
    apb_read(0, tb_otne.u_apb_a.ALARM, alarm);
    check_moved(1, "STX_ECC_UNCORR", 1, 1);
    check_moved(1, "STX_ECC_CORR", 0, 0);
    check_moved(1, "TX_BREAK", 1, 1);
    check_moved(1, "SOF_ERR", by_sof, by_sof);
    check_moved(1, "MFAS_ERR", !by_sof, !by_sof);
    check_moved(0, "FAS_ERR", 0, 0);
    check_moved(0, "SKEW_ERR", 0, 0);
    check_moved(0, "LANE_SLIP", 0, 0);
    check_moved(0, "VERD_REPLAY", 0, 0);
    check(alarm[2:0] == 0, $sformatf("B ALARM %08h after the %s with the injection, no alignment loss, OOF or LOF expected",
                                    alarm, what));
    check(tb_otne.u_mon_a.grid_losses == grid_a,
          $sformatf("A's line lost its frame grid after the %s", what));
    check(tb_otne.u_mon_b.grid_losses == grid_b, "B's line lost its frame grid");
    tb_otne.u_mon_a.lck_words_allowed = 0;
  endtask

  // The register map cannot place a receive injection on one word, so this one is armed as soon
  // as STATUS shows the lanes aligned again after a cut with moved lanes. The lanes stay aligned
  // through a short cut and drop out only when the moved lanes miss their FAS.
  task automatic receive_realign_injection();
    logic [31:0] status;
    logic [31:0] alarm;
    longint back;
    bit dropped = 0;
    take_baselines();
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_mon_b.disarm();
    for (int p = 0; p < LANES; p++) tb_otne.u_ch_ab.set_cut(p, 1);
    repeat (6 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    tb_otne.u_ch_ab.randomize_lanes($urandom_range(20, 100), 1, 1);
    for (int p = 0; p < LANES; p++) tb_otne.u_ch_ab.set_cut(p, 0);
    back = tb_otne.cycle;
    while (tb_otne.cycle - back < 64 * CYCLES_PER_FRAME) begin
      tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status);
      if (!status[tb_otne.u_apb_b.ST_LANE_ALIGN]) dropped = 1;
      else if (dropped) break;
    end
    tb_otne.u_apb_b.inject(tb_otne.u_apb_b.INJ_SRX_ECC_DOUBLE);
    $display("B aligned %.1f frames after the return, double error armed in its receive delay buffer at cycle %0d; %s",
             real'(tb_otne.cycle - back) / CYCLES_PER_FRAME, tb_otne.cycle,
             tb_otne.u_ch_ab.describe());
    check(dropped && status[tb_otne.u_apb_b.ST_LANE_ALIGN],
          $sformatf("B's lanes did not realign within 64 frames of the return (STATUS %08h)", status));
    close_window_ab(back, 96, "realignment");

    // from the pass on, nothing may lose the frame again
    tb_otne.u_apb_b.write(tb_otne.u_apb_b.ALARM, 32'hFFFFFFFF);
    repeat (16 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    tb_otne.u_apb_b.read(tb_otne.u_apb_b.ALARM, alarm);
    read_moves();
    check_moved(0, "SRX_ECC_UNCORR", 1, 1);
    check_moved(0, "VERD_REPLAY", 0, 0);
    check(alarm[4:0] == 0, $sformatf("B ALARM %08h after the pass that closed the realignment",
                                    alarm));
  endtask

  task automatic dly_break();
    transmit_break_injection(0);
    repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    transmit_break_injection(1);
    repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    receive_realign_injection();
  endtask

  // ---------------------------------------------------------------------------------------------
  // line valid on every cycle, and repeated slips

  longint line_watch_cycles = 0;
  longint line_idle_cycles = 0;
  bit line_watch = 0;

  initial
    forever begin
      @(posedge tb_otne.clk);
      if (line_watch) begin
        line_watch_cycles++;
        if (!tb_otne.a_line_rx_valid || !tb_otne.b_line_rx_valid) line_idle_cycles++;
      end
    end

  function automatic void check_line_always_valid();
    $display("line inputs watched for %0d cycles, %0d with a lane word missing", line_watch_cycles,
             line_idle_cycles);
    check(line_watch_cycles > 100 * CYCLES_PER_FRAME && line_idle_cycles == 0,
          $sformatf("line_rx_valid low on %0d of %0d watched cycles, the run needs it high throughout",
                    line_idle_cycles, line_watch_cycles));
  endfunction

  // the skew span of A to B, which test-tb-skew set to 120
  function automatic void check_skew_span();
    int low = 1 << 30;
    int high = -1;
    foreach (tb_otne.u_ch_ab.skew[p]) begin
      if (tb_otne.u_ch_ab.skew[p] < low) low = tb_otne.u_ch_ab.skew[p];
      if (tb_otne.u_ch_ab.skew[p] > high) high = tb_otne.u_ch_ab.skew[p];
    end
    check(high - low == 120 && tb_otne.u_ch_ab.offset[skew_low_lane] == 0 &&
              tb_otne.u_ch_ab.offset[skew_high_lane] == 0,
          $sformatf("A to B lanes span %0d lane words, 120 wanted", high - low));
  endfunction

  // a lane with room for one more word of delay before it is the most delayed one
  function automatic int slip_lane();
    int most = 0;
    int lane;
    for (int p = 1; p < LANES; p++) if (tb_otne.u_ch_ab.skew[p] > most) most = tb_otne.u_ch_ab.skew[p];
    do lane = $urandom_range(LANES - 1); while (tb_otne.u_ch_ab.skew[lane] + 3 > most);
    return lane;
  endfunction

  localparam int SLIPS = 4;

  // Four slips of one word on one lane of A to B, one lane FAS apart, later and earlier in turn.
  // With the line valid on every cycle the second and fourth realign the group, and at the OTU4
  // rate all four are absorbed.
  task automatic slip_series(input bit full_valid);
    int lane = slip_lane();
    string what = $sformatf("A to B physical lane %0d (skew %0d) %s", lane, tb_otne.u_ch_ab.skew[lane],
                            full_valid ? "with the line valid on every cycle" : "at the OTU4 rate");
    int strict_ab;
    int unaligned = 0;
    longint slipped;
    logic [31:0] status;
    logic [31:0] alarm;

    take_baselines();
    for (int n = 0; n < SLIPS; n++) begin
      bit realigns = full_valid && n % 2 == 1;
      string slip = $sformatf("slip %0d on %s", n + 1, what);
      tb_otne.u_apb_b.write(tb_otne.u_apb_b.ALARM, 32'hFFFFFFFF);
      strict_ab = tb_otne.u_sb_ab.strict_frames;
      wait_ahead_of_fas(1, lane, SLIP_LEAD);
      if (realigns) begin
        tb_otne.u_sb_ab.disarm();
        tb_otne.u_mon_b.disarm();
      end
      tb_otne.u_ch_ab.word_slip(lane, n % 2 ? -1 : 1);
      slipped = tb_otne.cycle;
      $display("%s at cycle %0d", slip, slipped);

      if (realigns) begin
        close_window_ab(slipped, 96, $sformatf("slip %0d", n + 1));
      end else begin
        for (int k = 0; k < 40; k++) begin
          repeat (CYCLES_PER_FRAME / 10) @(posedge tb_otne.clk);
          tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status);
          if (!status[0] || status[2:1] != 0) unaligned++;
        end
      end
      repeat (2 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      tb_otne.u_apb_b.read(tb_otne.u_apb_b.ALARM, alarm);
      check(alarm[0] == realigns && alarm[10] == realigns && alarm[11],
            $sformatf("B ALARM %08h after %s, %s", alarm, slip,
                      realigns ? "the slip should have realigned the group" :
                      "the slip should have been absorbed"));
      // a closed window restarts the scoreboard's count
      check(tb_otne.u_sb_ab.strict && tb_otne.u_sb_ab.strict_frames > (realigns ? 0 : strict_ab),
            $sformatf("B's client not exact after %s", slip));
    end
    check(unaligned == 0, $sformatf("%0d polls after the absorbed slips on %s saw no lane alignment, OOF or LOF",
                                    unaligned, what));
    read_moves();
    check_moved(0, "LANE_SLIP", SLIPS, SLIPS);
    check_moved(0, "SKEW_ERR", full_valid ? SLIPS / 2 : 0, full_valid ? SLIPS / 2 : 0);
    check_moved(0, "LRX_ECC_UNCORR", 0, 0);
    if (!full_valid) begin
      check_moved(0, "FEC_UNCORR", 0, 0);
      check_moved(0, "VERD_MISMATCH", 0, 0);
      check_moved(0, "VERD_LOST", 0, 0);
    end
  endtask

  // ---------------------------------------------------------------------------------------------

  task automatic run_hazard_test();
    open_window();
    case (test)
      "slot-drain": slot_drain();
      "key-tables": table_switch();
      "dly-break": dly_break();
      "slip-series": slip_series($test$plusargs("LINE_ALWAYS_VALID"));
      default: fail($sformatf("no hazard test named %s", test));
    endcase
    repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
  endtask

  function automatic void hazard_summary();
    if (line_watch) check_line_always_valid();
    if (test == "skew") check_skew_span();
    $display("KD-CHECKS %0d checks of %s, and %0d and %0d client frames compared strictly (A to B, B to A)",
             hazard_checks, test, tb_otne.u_sb_ab.strict_frames, tb_otne.u_sb_ba.strict_frames);
    if (hazard_checks == 0) fail("no check ran");
  endfunction
