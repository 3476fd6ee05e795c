// End-to-end sequences of the two-instance testbench
module kd_tb_tests;
  import kd_tb_pkg::*;
  import kd_model_pkg::*;
  import kd_tb_kex_pkg::*;

  localparam int CYCLES_PER_FRAME = 497;
  localparam int CHANNEL_LATENCY = 1;

  string test = "traffic";
  int frames_wanted = 1024;
  int smf_wanted = 64;
  int linkup_frames = 0;
  bit linked_up = 0;
  int errors = 0;
  longint watchdog_cycles;

  logic [255:0] key_ab;
  logic [255:0] key_ba;
  int unsigned aid_ab;
  int unsigned aid_ba;
  longint unsigned start_ab;
  longint unsigned start_ba;
  int tx_slot_ab;
  int tx_slot_ba;
  bit bypass = 0;
  logic [31:0] ctrl_base;
  int switches = 0;
  int rotations_done = 0;
  int load_phase = -1;
  bit rx_load_only = 0;

  function automatic void fail(input string msg);
    errors++;
    $error("test %s: %s", test, msg);
  endfunction

  function automatic logic [255:0] random_key();
    logic [255:0] k;
    for (int i = 0; i < 8; i++) k[32*i+:32] = $urandom();
    return k;
  endfunction

  // watchdog
  initial begin
    watchdog_cycles = 2_000_000;
    void'($value$plusargs("MAX_CYCLES=%d", watchdog_cycles));
    wait (tb_otne.cycle >= watchdog_cycles);
    $error("watchdog: test %s still running after %0d cycles", test, watchdog_cycles);
    report();
    $finish;
  end

  function automatic void report();
    $display(
        "A to B: client %0d strict frames (%0d also against the model's receiver), %0d lossy, %0d AIS; line %0d frames, %0d SMFs (%0d strict), %0d tags, model verdicts pass %0d fail %0d",
        tb_otne.u_sb_ab.strict_frames, tb_otne.u_sb_ab.model_frames, tb_otne.u_sb_ab.lossy_matched,
        tb_otne.u_sb_ab.ais_frames, tb_otne.u_mon_a.frames_seen, tb_otne.u_mon_a.smf_checked,
        tb_otne.u_mon_a.smf_strict, tb_otne.u_mon_a.tags_strict, tb_otne.u_mon_a.model_verdicts[0],
        tb_otne.u_mon_a.model_verdicts.sum() - tb_otne.u_mon_a.model_verdicts[0]);
    $display(
        "B to A: client %0d strict frames (%0d also against the model's receiver), %0d lossy, %0d AIS; line %0d frames, %0d SMFs (%0d strict), %0d tags, model verdicts pass %0d fail %0d",
        tb_otne.u_sb_ba.strict_frames, tb_otne.u_sb_ba.model_frames, tb_otne.u_sb_ba.lossy_matched,
        tb_otne.u_sb_ba.ais_frames, tb_otne.u_mon_b.frames_seen, tb_otne.u_mon_b.smf_checked,
        tb_otne.u_mon_b.smf_strict, tb_otne.u_mon_b.tags_strict, tb_otne.u_mon_b.model_verdicts[0],
        tb_otne.u_mon_b.model_verdicts.sum() - tb_otne.u_mon_b.model_verdicts[0]);
  endfunction

  task automatic configure_end(input bit is_a);
    logic [31:0] ctrl;
    logic [31:0] id;
    ctrl = (1 << tb_otne.u_apb_a.CTRL_FEC_CORR_EN);
    if (!bypass)
      ctrl |= (1 << tb_otne.u_apb_a.CTRL_SECURE) | (1 << tb_otne.u_apb_a.CTRL_AIS_ON_FAIL);
    ctrl_base = ctrl;
    if (is_a) begin
      tb_otne.u_apb_a.read(tb_otne.u_apb_a.ID, id);
      if (id != 32'h4B444F54) fail($sformatf("instance A ID reads %08h", id));
      tb_otne.u_apb_a.configure(ctrl, 4, aid_ab, aid_ba);
      if (bypass) return;
      tb_otne.u_apb_a.load_key(0, tx_slot_ab, key_ab, start_ab);
      tb_otne.u_apb_a.load_key(1, tx_slot_ba, key_ba, start_ba - 1);
      tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL,
                            ctrl | (tx_slot_ab << tb_otne.u_apb_a.CTRL_TX_SLOT));
      tb_otne.u_apb_a.wait_status(1 << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE,
                                  tx_slot_ab << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE, 20000,
                                  "transmit slot active");
    end else begin
      tb_otne.u_apb_b.read(tb_otne.u_apb_b.ID, id);
      if (id != 32'h4B444F54) fail($sformatf("instance B ID reads %08h", id));
      tb_otne.u_apb_b.configure(ctrl, 4, aid_ba, aid_ab);
      if (bypass) return;
      tb_otne.u_apb_b.load_key(0, tx_slot_ba, key_ba, start_ba);
      tb_otne.u_apb_b.load_key(1, tx_slot_ab, key_ab, start_ab - 1);
      tb_otne.u_apb_b.write(tb_otne.u_apb_b.CTRL,
                            ctrl | (tx_slot_ba << tb_otne.u_apb_b.CTRL_TX_SLOT));
      tb_otne.u_apb_b.wait_status(1 << tb_otne.u_apb_b.ST_TX_SLOT_ACTIVE,
                                  tx_slot_ba << tb_otne.u_apb_b.ST_TX_SLOT_ACTIVE, 20000,
                                  "transmit slot active");
    end
  endtask

  // load the standby slot at the receiver, then the transmitter, and switch to it
  task automatic switch_key(input bit from_a, input int gap_frames, inout int slot);
    logic [31:0] status;
    logic [255:0] key = random_key();
    longint unsigned start = {1'b0, 31'($urandom()), 32'($urandom())} + 1;
    int next = 1 - slot;
    repeat (gap_frames * CYCLES_PER_FRAME) @(posedge tb_otne.clk);

    // +LOAD_PHASE=f: start the loads when the receiving client has just delivered frame f of an SMF
    if (load_phase >= 0)
      while ((from_a ? tb_otne.u_sb_ab.last_mfas : tb_otne.u_sb_ba.last_mfas) % 16 != load_phase)
        @(posedge tb_otne.clk);
    $display("%s to %s: loading slot %0d at both ends from cycle %0d", from_a ? "A" : "B",
             from_a ? "B" : "A", next, tb_otne.cycle);
    if (from_a) tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status);
    else tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, status);
    $display("%s to %s: receiver STATUS %08h before the load (RX_SLOT_ACTIVE %0d, RX_STATE %0d)",
             from_a ? "A" : "B", from_a ? "B" : "A", status, status[11], status[17:16]);
    if (from_a) begin
      tb_otne.u_mon_a.set_key(next, key, start);
      tb_otne.u_mon_a.load_far_key(next, key, start - 1);
      tb_otne.u_apb_b.load_key(1, next, key, start - 1);
      $display("A to B: B receive slot %0d loaded, cycle %0d, B client last delivered MFAS %02x",
               next, tb_otne.cycle, tb_otne.u_sb_ab.last_mfas);
      if (rx_load_only) return;
      tb_otne.u_apb_a.load_key(0, next, key, start);
      $display("A to B: A transmit slot %0d loaded, cycle %0d", next, tb_otne.cycle);
      tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL,
                            ctrl_base | (next << tb_otne.u_apb_a.CTRL_TX_SLOT));
      tb_otne.u_apb_a.wait_status(1 << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE,
                                  next << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE, 20000,
                                  "transmit slot switch");
    end else begin
      tb_otne.u_mon_b.set_key(next, key, start);
      tb_otne.u_mon_b.load_far_key(next, key, start - 1);
      tb_otne.u_apb_a.load_key(1, next, key, start - 1);
      $display("B to A: A receive slot %0d loaded, cycle %0d, A client last delivered MFAS %02x",
               next, tb_otne.cycle, tb_otne.u_sb_ba.last_mfas);
      if (rx_load_only) return;
      tb_otne.u_apb_b.load_key(0, next, key, start);
      $display("B to A: B transmit slot %0d loaded, cycle %0d", next, tb_otne.cycle);
      tb_otne.u_apb_b.write(tb_otne.u_apb_b.CTRL,
                            ctrl_base | (next << tb_otne.u_apb_b.CTRL_TX_SLOT));
      tb_otne.u_apb_b.wait_status(1 << tb_otne.u_apb_b.ST_TX_SLOT_ACTIVE,
                                  next << tb_otne.u_apb_b.ST_TX_SLOT_ACTIVE, 20000,
                                  "transmit slot switch");
    end
    $display("%s now sends under slot %0d (counter %0h) seen at cycle %0d", from_a ? "A" : "B",
             next, start, tb_otne.cycle);
    slot = next;
  endtask

  task automatic rotate_keys(input bit from_a, input int gap_frames);
    int slot = from_a ? tx_slot_ab : tx_slot_ba;
    for (int n = 0; n < switches; n++) switch_key(from_a, gap_frames, slot);
    rotations_done++;
  endtask

  // instance A's management reset alone: traffic must not notice
  task automatic management_reset_a();
    logic [31:0] value;
    bit err;
    @(posedge tb_otne.pclk);
    tb_otne.a_management_reset <= 1;
    repeat (8) @(posedge tb_otne.pclk);
    tb_otne.a_management_reset <= 0;
    $display("A management reset released at cycle %0d", tb_otne.cycle);

    // first access: counter bank refused, then the pclk registers at their reset values
    tb_otne.u_apb_a.transfer(0, tb_otne.u_apb_a.CNT_BASE, 0, value, err);
    if (!err || value != 0)
      fail($sformatf(
           "counter read right after the management reset gave %08h, pslverr %0d", value, err));
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.ID, value);
    if (value != 32'h4B444F54) fail($sformatf("ID reads %08h after the management reset", value));
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.CTRL, value);
    if (value != 32'h00000004) fail($sformatf("CTRL reads %08h after the management reset", value));
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.LOF_THR, value);
    if (value != 32'h0A080A08)
      fail($sformatf("LOF_THR reads %08h after the management reset", value));
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.TX_AID, value);
    if (value != 0) fail($sformatf("TX_AID reads %08h after the management reset", value));

    // the datapath runs on with its old set
    tb_otne.u_apb_a.wait_status(1 << tb_otne.u_apb_a.ST_DP_READY, 1 << tb_otne.u_apb_a.ST_DP_READY,
                                100, "DP_READY after the management reset");
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, value);
    if (value[0] != 1 || value[10] != tx_slot_ab[0])
      fail($sformatf("STATUS %08h after the management reset, datapath should be untouched", value
           ));
  endtask

  // instance A's datapath reset alone: keys are gone, software reloads them
  task automatic datapath_reset_a();
    logic [31:0] value;
    logic [31:0] bank_word;
    bit err;
    longint unsigned restart = start_ab + 64'h1_0000_0000;
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_sb_ba.disarm();
    tb_otne.u_mon_a.disarm();
    tb_otne.u_mon_b.disarm();
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.CNT_BASE, bank_word);
    @(posedge tb_otne.clk);
    tb_otne.a_datapath_reset <= 1;

    // while the datapath is in reset: registers kept, datapath status zero
    // The counter read completes on the third pclk edge after rst_n asserts, where DP_READY may
    // only now clear, so it is refused or returns the bank as it stood before the reset.
    tb_otne.u_apb_a.transfer(0, tb_otne.u_apb_a.CNT_BASE, 0, value, err);
    if (err ? value != 0 : value != bank_word)
      fail($sformatf(
           "counter read during the datapath reset gave %08h, pslverr %0d, expected zero refused or %08h",
           value, err, bank_word));
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.CTRL, value);
    if (value != (ctrl_base | (tx_slot_ab << tb_otne.u_apb_a.CTRL_TX_SLOT)))
      fail($sformatf("CTRL reads %08h during the datapath reset", value));
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, value);
    if ((value & 32'h004F_FFFF) != 0)
      fail($sformatf(
           "STATUS reads %08h during the datapath reset (DP_READY and datapath fields must be zero)",
           value
           ));
    @(posedge tb_otne.clk);
    tb_otne.a_datapath_reset <= 0;
    $display("A datapath reset released at cycle %0d", tb_otne.cycle);

    // counters readable once DP_READY is back, key slots empty
    tb_otne.u_apb_a.wait_status(1 << tb_otne.u_apb_a.ST_DP_READY, 1 << tb_otne.u_apb_a.ST_DP_READY,
                                100, "DP_READY after the datapath reset");
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.CNT_BASE, value);
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, value);
    if (value[15:12] != 0)
      fail($sformatf("STATUS %08h after the datapath reset, key slots should be empty", value));

    reload_a(restart);
  endtask

  // instance A zeroized in mid-traffic: ODU-LCK, never clear payload, until software reloads
  task automatic zeroize_a();
    logic [31:0] value;
    longint unsigned restart = start_ab + 64'h2_0000_0000;
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_sb_ba.disarm();
    tb_otne.u_mon_a.disarm();
    tb_otne.u_mon_b.disarm();
    tb_otne.u_mon_a.tag_may_drop = 1;
    tb_otne.u_apb_a.command(tb_otne.u_apb_a.CMD_ZEROIZE);
    $display("A zeroized at cycle %0d", tb_otne.cycle);
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, value);
    if (value[15:12] != 0)
      fail($sformatf("STATUS %08h after zeroize, key slots should be empty", value));

    // a few SMFs of ODU-LCK on the line before the keys come back
    repeat (40 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    if (tb_otne.u_mon_a.lck_frames < 16)
      fail($sformatf("only %0d ODU-LCK frames after zeroize", tb_otne.u_mon_a.lck_frames));

    // the active slot register survives zeroize and a load of the active slot is refused,
    // so the new key goes into the other slot at both ends and A switches to it
    tx_slot_ab = 1 - tx_slot_ab;
    tb_otne.u_mon_a.set_key(tx_slot_ab, key_ab, restart);
    tb_otne.u_mon_a.load_far_key(tx_slot_ab, key_ab, restart - 1);
    tb_otne.u_mon_a.expect_slot = tx_slot_ab;
    tb_otne.u_apb_b.load_key(1, tx_slot_ab, key_ab, restart - 1);
    reload_a(restart);
  endtask

  // keys again, the transmit counter well above anything used before
  task automatic reload_a(input longint unsigned restart);
    tb_otne.u_mon_a.set_key(tx_slot_ab, key_ab, restart);
    tb_otne.u_apb_a.load_key(0, tx_slot_ab, key_ab, restart);
    tb_otne.u_apb_a.load_key(1, tx_slot_ba, key_ba, start_ba - 1);
    tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL,
                          ctrl_base | (tx_slot_ab << tb_otne.u_apb_a.CTRL_TX_SLOT));
    tb_otne.u_apb_a.wait_status(1 << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE,
                                tx_slot_ab << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE, 20000,
                                "transmit slot active after the reload");
    $display("A reloaded at cycle %0d", tb_otne.cycle);
  endtask

  // both ends aligned, decrypting, and the line monitors past one whole SMF
  task automatic wait_link_up(input int max_frames);
    longint start = tb_otne.cycle;
    logic [31:0] status_a;
    logic [31:0] status_b;
    logic [31:0] down = 32'h1E;
    int matched_ab = tb_otne.u_sb_ab.lossy_matched;
    int matched_ba = tb_otne.u_sb_ba.lossy_matched;
    int smf_a = tb_otne.u_mon_a.smf_checked;
    int smf_b = tb_otne.u_mon_b.smf_checked;
    linked_up = 0;
    forever begin
      repeat (CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      if (tb_otne.u_sb_ab.lossy_matched >= matched_ab + 2 && tb_otne.u_sb_ba.lossy_matched >= matched_ba + 2 &&
          (bypass || tb_otne.u_mon_a.smf_checked > smf_a && tb_otne.u_mon_b.smf_checked > smf_b)) begin
        fork
          tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, status_a);
          tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status_b);
        join
        if (status_a[0] && status_b[0] && (status_a & down) == 0 && (status_b & down) == 0) break;
      end
      if (tb_otne.cycle - start > longint'(max_frames) * CYCLES_PER_FRAME) begin
        fork
          tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, status_a);
          tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status_b);
        join
        fail($sformatf(
             "no link after %0d frames (STATUS A %08h, B %08h)", max_frames, status_a, status_b));
        fork
          tb_otne.u_apb_a.snapshot(0);
          tb_otne.u_apb_b.snapshot(0);
        join
        $display("instance A counters since reset:%s", tb_otne.u_apb_a.counters_text());
        $display("instance B counters since reset:%s", tb_otne.u_apb_b.counters_text());
        report();
        return;
      end
    end
    linkup_frames = (tb_otne.cycle - start) / CYCLES_PER_FRAME;
    linked_up = 1;
    $display("link up after %0d frames of traffic", linkup_frames);
  endtask

  task automatic open_window();
    // the snapshot's clear must come after the table loads, which can count SECDED errors
    if ($test$plusargs("TCM_TRACE")) trace_run_wait_loaded();
    fork
      tb_otne.u_apb_a.snapshot(1);
      tb_otne.u_apb_b.snapshot(1);
    join
    if ($test$plusargs("TCM_TRACE")) trace_run_count_base();
    // ALARM bit 28 clears only with the TCM and trail trace alarms under it
    if (tcm2_owns(test) || $test$plusargs("TCM_LEVELS") || $test$plusargs("TCM_TRACE"))
      tcm2_alarms_clear();
    tb_otne.u_apb_a.write(tb_otne.u_apb_a.ALARM, 32'hFFFFFFFF);
    tb_otne.u_apb_b.write(tb_otne.u_apb_b.ALARM, 32'hFFFFFFFF);
    tb_otne.u_sb_ab.arm_strict();
    tb_otne.u_sb_ba.arm_strict();
    tb_otne.u_mon_a.arm_strict();
    tb_otne.u_mon_b.arm_strict();
  endtask

  function automatic bit window_done();
    if (rotations_done < 2 && switches > 0) return 0;
    if (bypass)
      return tb_otne.u_sb_ab.strict_frames >= frames_wanted && tb_otne.u_sb_ba.strict_frames >= frames_wanted &&
          tb_otne.u_mon_a.frames_strict >= frames_wanted && tb_otne.u_mon_b.frames_strict >= frames_wanted;
    return tb_otne.u_sb_ab.strict_frames >= frames_wanted && tb_otne.u_sb_ba.strict_frames >= frames_wanted &&
        tb_otne.u_mon_a.smf_strict >= smf_wanted && tb_otne.u_mon_b.smf_strict >= smf_wanted &&
        tb_otne.u_mon_a.tags_strict >= smf_wanted && tb_otne.u_mon_b.tags_strict >= smf_wanted;
  endfunction

  // every counter zero apart from passing verdicts and transmitted SMFs
  task automatic check_end(input bit is_a);
    string name = is_a ? "A" : "B";
    logic [31:0] status;
    logic [31:0] alarm;
    int unsigned value;
    if (is_a) begin
      tb_otne.u_apb_a.snapshot(0);
      tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, status);
      tb_otne.u_apb_a.read(tb_otne.u_apb_a.ALARM, alarm);
    end else begin
      tb_otne.u_apb_b.snapshot(0);
      tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status);
      tb_otne.u_apb_b.read(tb_otne.u_apb_b.ALARM, alarm);
    end
    $display("instance %s counters over the window:%s", name,
             is_a ? tb_otne.u_apb_a.counters_text() : tb_otne.u_apb_b.counters_text());
    for (int i = 0; i < tb_otne.u_apb_a.COUNTERS; i++) begin
      string counter_name = tb_otne.u_apb_a.COUNTER_NAME[i];
      value = is_a ? tb_otne.u_apb_a.counter[i] : tb_otne.u_apb_b.counter[i];
      if (bypass && (counter_name == "VERD_PASS" || counter_name == "TX_SMF")) begin
        continue;
      end else if (counter_name == "VERD_PASS" || counter_name == "TX_SMF") begin
        if (value < smf_wanted)
          fail($sformatf(
               "instance %s %s is %0d over %0d SMFs", name, counter_name, value, smf_wanted));
      end else if (value != 0) begin
        fail($sformatf("instance %s %s is %0d on a clean line", name, counter_name, value));
      end
    end
    if (status[0] != 1 || status[9:1] != 0)
      fail($sformatf(
           "instance %s STATUS %08h at the end (aligned, no defect expected)", name, status));
    if (alarm != 0) fail($sformatf("instance %s ALARM %08h raised inside the window", name, alarm));
  endtask

  // latency of every row of every frame both instances carried in the window
  task automatic report_latency();
    int tx_max = -1;
    int tx_min = 1 << 30;
    int rx_max = -1;
    int rx_min = 1 << 30;
    int rows = 0;
    for (int stream = 0; stream < 2; stream++) begin
      kd_store store = get_stream(stream);
      foreach (store.frames[serial]) begin
        kd_frame f = store.frames[serial];
        for (int r = 0; r < ROWS; r++) begin
          if (f.t_in[r] < 0 || f.t_line[r] < 0 || f.t_out[r] < 0) continue;
          tx_max = max(tx_max, f.t_line[r] - f.t_in[r]);
          tx_min = min(tx_min, f.t_line[r] - f.t_in[r]);
          rx_max = max(rx_max, f.t_out[r] - f.t_line[r] - CHANNEL_LATENCY);
          rx_min = min(rx_min, f.t_out[r] - f.t_line[r] - CHANNEL_LATENCY);
          rows++;
        end
      end
    end
    if (rows == 0) begin
      fail("no row was seen at all three points, latency not measured");
      return;
    end
    $display(
        "KD-LATENCY receive %0d cycles (min %0d, limit 400), transmit %0d cycles (min %0d, limit 120), %0d rows, measured by make test-tb-latency",
        rx_max, rx_min, tx_max, tx_min, rows);
    if (rx_max > 400) fail($sformatf("receive latency %0d cycles exceeds 400", rx_max));
    if (tx_max > 120) fail($sformatf("transmit latency %0d cycles exceeds 120", tx_max));
  endtask

  function automatic longint max(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic longint min(longint a, longint b);
    return a < b ? a : b;
  endfunction

  // B's passing verdicts, through a snapshot that clears nothing
  task automatic read_pass_b(output int unsigned value);
    logic [31:0] word;
    tb_otne.u_apb_b.sequence_lock.get(1);
    tb_otne.u_apb_b.command(tb_otne.u_apb_b.CMD_SNAPSHOT);
    tb_otne.u_apb_b.read(tb_otne.u_apb_b.CNT_BASE + 4 * tb_otne.u_apb_b.counter_index("VERD_PASS"),
                         word);
    tb_otne.u_apb_b.sequence_lock.put(1);
    value = word;
  endtask

  // wait for the next frame leaving A whose MFAS[3:0] is phase
  task automatic wait_phase_a(input int phase);
    int seen = tb_otne.u_mon_a.frames_seen;
    forever begin
      @(posedge tb_otne.clk);
      if (tb_otne.u_mon_a.frames_seen != seen) begin
        seen = tb_otne.u_mon_a.frames_seen;
        if ((tb_otne.u_mon_a.prev_mfas + 1) % SMF_FRAMES == phase) return;
      end
    end
  endtask

  // B's first pass after the return, in frames, or -1 when none came within limit frames
  task automatic wait_pass_b(input longint since, input int limit, output real frames);
    int unsigned pass_at_return;
    int unsigned now;
    frames = -1;
    read_pass_b(pass_at_return);
    while (tb_otne.cycle - since < longint'(limit) * CYCLES_PER_FRAME) begin
      read_pass_b(now);
      if (now > pass_at_return) begin
        frames = real'(tb_otne.cycle - since) / CYCLES_PER_FRAME;
        return;
      end
    end
  endtask

  int  phase_first = 0;
  int  phase_count = SMF_FRAMES;
  real recovery_worst = -1;
  int  recoveries = 0;
  int  recovery_failures = 0;

  // cut A to B and bring the lanes back with new offsets, skew and (all lanes) order
  task automatic cut_and_return(input int phase, input bit one_lane);
    int lane = $urandom_range(LANES - 1);
    int hold_ns = $urandom_range(5000, 11000);
    longint cut_cycle;
    longint return_cycle;
    real frames;
    real cut_us;

    tb_otne.u_sb_ab.disarm();
    tb_otne.u_mon_b.disarm();
    @(posedge tb_otne.clk);
    for (int p = 0; p < LANES; p++) if (!one_lane || p == lane) tb_otne.u_ch_ab.set_cut(p, 1);
    cut_cycle = tb_otne.cycle;
    repeat (hold_ns * 425 / 1000) @(posedge tb_otne.clk);
    wait_phase_a(phase);

    // the cut lane keeps inside the others' skew window, which is at most 60 lane words wide
    if (one_lane) begin
      tb_otne.u_ch_ab.skew[lane]   = $urandom_range(100);
      tb_otne.u_ch_ab.offset[lane] = $urandom_range(15);
    end else begin
      tb_otne.u_ch_ab.randomize_lanes($urandom_range(20, 110), 1, 1);
    end
    for (int p = 0; p < LANES; p++) tb_otne.u_ch_ab.set_cut(p, 0);
    return_cycle = tb_otne.cycle;
    cut_us = real'(return_cycle - cut_cycle) / 425.0;
    if (cut_us < 5.0 || cut_us > 30.0)
      fail($sformatf("cut of %.1f us is outside 5 to 30 us", cut_us));

    wait_pass_b(return_cycle, 96, frames);
    recoveries++;
    $display(
        "recovery %0d: %s cut %.1f us, return at SMF frame %0d, first pass after %.1f frames; %s",
        recoveries, one_lane ? $sformatf("lane %0d", lane) : "all lanes", cut_us, phase, frames,
        tb_otne.u_ch_ab.describe());
    if (frames < 0 || frames > 64.0) begin
      recovery_failures++;
      fail($sformatf(
           "no passing verdict at B within %0d frames of the return at SMF frame %0d",
           frames < 0 ? 96 : 64,
           phase
           ));
    end
    if (frames > recovery_worst || frames < 0) recovery_worst = frames < 0 ? 96 : frames;

    // every client frame from here on must be exact and in order
    tb_otne.u_sb_ab.arm_strict();
    tb_otne.u_mon_b.arm_strict();
    repeat (6 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    if (!tb_otne.u_sb_ab.strict)
      fail($sformatf(
           "B's client has no matching frame %0d frames after the return",
           (tb_otne.cycle - return_cycle) / CYCLES_PER_FRAME
           ));
    repeat (12 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
  endtask

  task automatic recovery_sweep(input int first, input int count);
    for (int k = 0; k < count; k++) begin
      int phase = (first + k) % SMF_FRAMES;
      cut_and_return(phase, phase % 2);
    end
    $display(
        "KD-RECOVERY %0d returns over SMF frames %0d to %0d, worst first pass %.1f frames after the return (limit 64)",
        recoveries, first, (first + count - 1) % SMF_FRAMES, recovery_worst);
  endtask

  `include "kd_tb_campaign.svh"

  // corner cases
  int sof_index = 5;
  int unsigned base_a[];
  int unsigned base_b[];

  task automatic take_baselines();
    fork
      tb_otne.u_apb_a.snapshot(0);
      tb_otne.u_apb_b.snapshot(0);
    join
    base_a = new[tb_otne.u_apb_a.COUNTERS];
    base_b = new[tb_otne.u_apb_b.COUNTERS];
    foreach (base_a[i]) begin
      base_a[i] = tb_otne.u_apb_a.counter[i];
      base_b[i] = tb_otne.u_apb_b.counter[i];
    end
  endtask

  // counter moves since take_baselines, read through a new snapshot
  task automatic read_moves();
    fork
      tb_otne.u_apb_a.snapshot(0);
      tb_otne.u_apb_b.snapshot(0);
    join
    $display("moves since the baseline: A%s; B%s", moves_text(1), moves_text(0));
  endtask

  function automatic int unsigned moved(input bit is_a, input string name);
    int i = tb_otne.u_apb_a.counter_index(name);
    return is_a ? tb_otne.u_apb_a.counter[i] - base_a[i] : tb_otne.u_apb_b.counter[i] - base_b[i];
  endfunction

  function automatic string moves_text(input bit is_a);
    string text = "";
    for (int i = 0; i < tb_otne.u_apb_a.COUNTERS; i++)
    if (moved(is_a, tb_otne.u_apb_a.COUNTER_NAME[i]) != 0)
      text = {
        text,
        $sformatf(
            " %s+%0d", tb_otne.u_apb_a.COUNTER_NAME[i], moved(is_a, tb_otne.u_apb_a.COUNTER_NAME[i])
        )
      };
    return text == "" ? " none" : text;
  endfunction

  function automatic void expect_moved(input bit is_a, input string name, input int unsigned low,
                                       input int unsigned high);
    int unsigned value = moved(is_a, name);
    if (value < low || value > high)
      fail($sformatf(
           "instance %s CNT_%s moved by %0d, expected %0d to %0d",
           is_a ? "A" : "B",
           name,
           value,
           low,
           high
           ));
  endfunction

  // full MFAS of A's next frame with MFAS[3:0] = index, at least two frames ahead of the line
  function automatic int mfas_ahead_a(input int index);
    int next = tb_otne.u_mon_a.prev_mfas + 2;
    return (next + ((index - next) % SMF_FRAMES + SMF_FRAMES) % SMF_FRAMES) & 8'hFF;
  endfunction

  task automatic wait_flips(input int done_before);
    while (tb_otne.u_ch_ab.flips_done == done_before) @(posedge tb_otne.clk);
  endtask

  // close a loss window on A to B
  task automatic close_window_ab(input longint since, input int limit, input string what);
    real frames;
    wait_pass_b(since, limit, frames);
    if (frames < 0)
      fail($sformatf("no passing verdict at B within %0d frames after the %s", limit, what));
    else $display("first pass at B %.1f frames after the %s", frames, what);
    tb_otne.u_sb_ab.arm_strict();
    tb_otne.u_mon_a.arm_strict();
    tb_otne.u_mon_b.arm_strict();
    repeat (6 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    if (!tb_otne.u_sb_ab.strict)
      fail($sformatf("B's client is not exact 6 frames after the %s pass", what));
  endtask

  // counter bytes uncorrectable in both header copies
  task automatic corner_header_codeword();
    int done = tb_otne.u_ch_ab.flips_done;
    take_baselines();
    tb_otne.u_ch_ab.plan_uncorrectable(3, 12);
    tb_otne.u_ch_ab.plan_uncorrectable(2, 12);
    tb_otne.u_ch_ab.arm_flips(mfas_ahead_a(14), 2);
    wait_flips(done);
    $display("counter bytes of both header copies in uncorrectable codewords at cycle %0d",
             tb_otne.cycle);
    repeat (40 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    read_moves();
    expect_moved(0, "FEC_UNCORR", 4, 4);
    expect_moved(0, "VERD_PASS", 2, 4);
    expect_moved(0, "VERD_MISMATCH", 0, 0);
    expect_moved(0, "VERD_LOST", 0, 0);
    expect_moved(0, "VERD_REPLAY", 0, 0);
  endtask

  // tag byte uncorrectable
  task automatic corner_tag_codeword();
    int done = tb_otne.u_ch_ab.flips_done;
    int ais = tb_otne.u_sb_ab.ais_frames;
    longint hit;
    take_baselines();
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_ch_ab.plan_uncorrectable(1, 0);
    tb_otne.u_ch_ab.arm_flips(mfas_ahead_a(0), 1);
    wait_flips(done);
    hit = tb_otne.cycle;
    $display("tag byte 0 in an uncorrectable codeword at cycle %0d", hit);
    close_window_ab(hit, 40, "tag error");
    repeat (20 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    read_moves();
    expect_moved(0, "FEC_UNCORR", 1, 1);
    expect_moved(0, "VERD_MISMATCH", 1, 1);
    expect_moved(0, "VERD_LOST", 0, 0);
    expect_moved(0, "VERD_REPLAY", 0, 0);
    $display("B's client received %0d ODU-AIS frames after the mismatch",
             tb_otne.u_sb_ab.ais_frames - ais);
    if (tb_otne.u_sb_ab.ais_frames == ais) fail("no ODU-AIS at B's client after the tag mismatch");
  endtask

  // one uncorrectable MFAS byte costs nothing beyond that byte
  task automatic corner_mfas_codeword();
    int done = tb_otne.u_ch_ab.flips_done;
    int ais;
    int skipped;
    int matched;
    int first_serial;
    take_baselines();
    tb_otne.u_sb_ab.disarm();
    ais = tb_otne.u_sb_ab.ais_frames;
    skipped = tb_otne.u_sb_ab.lossy_skipped;
    matched = tb_otne.u_sb_ab.lossy_matched;
    first_serial = tb_otne.u_sb_ab.last_serial;
    tb_otne.u_ch_ab.plan_uncorrectable(0, MFAS_POS);
    tb_otne.u_ch_ab.arm_flips(mfas_ahead_a(5), 1);
    wait_flips(done);
    $display("MFAS byte in an uncorrectable codeword at cycle %0d", tb_otne.cycle);
    repeat (2 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    tb_otne.u_sb_ab.arm_strict();
    repeat (40 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    read_moves();
    if (!tb_otne.u_sb_ab.strict) fail("B's client did not return to exact frames");
    if (tb_otne.u_sb_ab.lossy_skipped - skipped != 1 || tb_otne.u_sb_ab.ais_frames != ais)
      fail($sformatf(
           "%0d client frames differed and %0d were ODU-AIS, expected one frame with the errored MFAS",
           tb_otne.u_sb_ab.lossy_skipped - skipped,
           tb_otne.u_sb_ab.ais_frames - ais
           ));
    if (tb_otne.u_sb_ab.last_serial - first_serial !=
        tb_otne.u_sb_ab.lossy_matched - matched + 1 + tb_otne.u_sb_ab.strict_frames)
      fail($sformatf(
           "client frames were lost around the errored MFAS: serial %0d to %0d, %0d matched before the window, %0d differed, %0d exact",
           first_serial,
           tb_otne.u_sb_ab.last_serial,
           tb_otne.u_sb_ab.lossy_matched - matched,
           tb_otne.u_sb_ab.lossy_skipped - skipped,
           tb_otne.u_sb_ab.strict_frames
           ));
    expect_moved(0, "FEC_UNCORR", 1, 1);
    expect_moved(0, "VERD_PASS", 2, 3);
    expect_moved(0, "VERD_MISMATCH", 0, 0);
    expect_moved(0, "VERD_LOST", 0, 0);
  endtask

  // signalled slot empty at the receiver
  task automatic corner_empty_slot();
    int next = 1 - tx_slot_ab;
    logic [255:0] key = random_key();
    longint unsigned start;
    logic [31:0] status;
    int ais = tb_otne.u_sb_ab.ais_frames;
    longint loaded;
    take_baselines();

    // the empty slot's floor reads zero, and A starts just above it so that B's prediction
    // follows the header to the empty slot rather than treating it as a counter jump
    start = tb_otne.u_apb_b.rx_floor[next] + 1;
    if (start != 1) fail($sformatf("B's empty slot %0d has floor %0h", next, start - 1));
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_mon_a.expect_slot = -1;
    tb_otne.u_mon_a.set_key(next, key, start);
    tb_otne.u_apb_a.load_key(0, next, key, start);
    tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL, ctrl_base | (next << tb_otne.u_apb_a.CTRL_TX_SLOT));
    tb_otne.u_apb_a.wait_status(1 << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE,
                                next << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE, 20000,
                                "transmit slot switch");
    $display("A sends under slot %0d from cycle %0d, B's slot %0d is empty", next, tb_otne.cycle,
             next);
    repeat (56 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    read_moves();
    expect_moved(0, "VERD_NOKEY", 2, 4);
    expect_moved(0, "VERD_MISMATCH", 0, 0);
    expect_moved(0, "VERD_REPLAY", 0, 0);
    tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status);
    if (status[14+next]) fail($sformatf("B STATUS %08h shows slot %0d ready", status, next));
    if (tb_otne.u_sb_ab.ais_frames - ais < 32)
      fail($sformatf(
           "only %0d ODU-AIS frames at B's client during the no-key SMFs",
           tb_otne.u_sb_ab.ais_frames - ais
           ));

    tb_otne.u_mon_a.load_far_key(next, key, start - 1);
    tb_otne.u_apb_b.load_key(1, next, key, start - 1);
    loaded = tb_otne.cycle;
    $display("B's slot %0d loaded at cycle %0d", next, loaded);
    close_window_ab(loaded, 40, "receive key load");
    tx_slot_ab = next;
  endtask

  // check A's line log from the jump: ODU-AIS to the next SMF start (or the one after, when the
  // jump lands on MFAS[3:0] = 0), the broken SMF's tag zero, and counters one apart throughout
  function automatic void check_break_log(input int jump_to);
    int first = -1;
    int resume;
    int tag_at[$];
    longint unsigned last_counter = 0;
    bit have_counter = 0;
    for (int i = 0; i < tb_otne.u_mon_a.log_mfas.size(); i++)
    if (tb_otne.u_mon_a.log_mfas[i] == jump_to && first < 0) first = i;
    if (first < 0) begin
      fail($sformatf("MFAS %02x never seen on A's line after the jump", jump_to));
      return;
    end
    resume = first + (SMF_FRAMES - jump_to % SMF_FRAMES) % SMF_FRAMES;
    if (jump_to % SMF_FRAMES == 0) resume = first + SMF_FRAMES;
    if (resume + 2 > tb_otne.u_mon_a.log_mfas.size()) begin
      fail("A's line log ends before encryption resumes");
      return;
    end
    for (int i = first; i < resume; i++)
    if (!tb_otne.u_mon_a.log_ais[i])
      fail($sformatf(
           "A's line frame MFAS %02x after the jump to %02x is not ODU-AIS",
           tb_otne.u_mon_a.log_mfas[i],
           jump_to
           ));
    tag_at.push_back(resume);
    if (jump_to % SMF_FRAMES == 0) tag_at.push_back(first);
    if (tb_otne.u_mon_a.log_ais[resume])
      fail($sformatf("A's line still sends ODU-AIS at MFAS %02x", tb_otne.u_mon_a.log_mfas[resume]
           ));
    foreach (tag_at[n]) begin
      int at = tag_at[n];
      for (int i = 0; i < 10; i++) begin
        if (tb_otne.u_mon_a.log_soh[10*at+i] != 0 || (i < 6 && tb_otne.u_mon_a.log_soh[10*(at+1)+i] != 0)) begin
          fail($sformatf(
               "the tag of a broken SMF is not zero at MFAS %02x", tb_otne.u_mon_a.log_mfas[at]));
          break;
        end
      end
    end
    for (int i = 0; i < tb_otne.u_mon_a.log_mfas.size(); i++)
    if (tb_otne.u_mon_a.log_mfas[i] % SMF_FRAMES == 15) begin
      longint unsigned counter = 0;
      for (int b = 1; b <= 8; b++) counter = (counter << 8) | tb_otne.u_mon_a.log_soh[10*i+b];
      if (have_counter && counter != last_counter + 1)
        fail($sformatf(
             "header counter %0h follows %0h on A's line around the break", counter, last_counter));
      last_counter = counter;
      have_counter = 1;
    end
  endfunction

  // client MFAS jump from MFAS[3:0] = 7
  task automatic corner_mfas_jump(input int to_index);
    int jump_to;
    longint jumped;
    take_baselines();
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_mon_a.disarm();
    tb_otne.u_mon_b.disarm();
    tb_otne.u_mon_a.log_mfas.delete();
    tb_otne.u_mon_a.log_ais.delete();
    tb_otne.u_mon_a.log_soh.delete();
    tb_otne.u_mon_a.log_frames = 1;
    while (tb_otne.u_gen_a.current.b[MFAS_POS] % SMF_FRAMES != 7) @(posedge tb_otne.clk);
    jump_to = (tb_otne.u_gen_a.source.mfas + 32 + (to_index - 8)) & 8'hFF;
    tb_otne.u_gen_a.source.mfas = jump_to;
    jumped = tb_otne.cycle;
    $display("A's client jumps from MFAS %02x to %02x at cycle %0d",
             tb_otne.u_gen_a.current.b[MFAS_POS], jump_to, jumped);
    repeat (40 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    tb_otne.u_mon_a.log_frames = 0;
    read_moves();
    expect_moved(1, "MFAS_ERR", 1, 1);
    expect_moved(1, "TX_BREAK", 1, 1);
    expect_moved(1, "SOF_ERR", 0, 0);
    check_break_log(jump_to);
    close_window_ab(jumped, 80, "MFAS jump");
  endtask

  // misplaced client sof
  task automatic corner_misplaced_sof(input int index);
    longint cut;
    take_baselines();
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_mon_a.disarm();
    tb_otne.u_mon_b.disarm();
    while (tb_otne.u_gen_a.current.b[MFAS_POS] % SMF_FRAMES == index) @(posedge tb_otne.clk);
    while (tb_otne.u_gen_a.current.b[MFAS_POS] % SMF_FRAMES != index) @(posedge tb_otne.clk);
    tb_otne.u_gen_a.cut_at_word = 150 + $urandom_range(100);
    wait (tb_otne.u_gen_a.cut_at_word < 0);
    cut = tb_otne.cycle;
    $display("A's client sof moved by a short frame %0d of an SMF at cycle %0d", index, cut);
    repeat (48 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    read_moves();
    expect_moved(1, "SOF_ERR", 1, 3);
    expect_moved(1, "TX_BREAK", 1, 2);

    // until the grid moves, the MFAS is taken from the middle of the client's frames
    expect_moved(1, "MFAS_ERR", 0, 4);
    close_window_ab(cut, 96, "misplaced sof");
  endtask

  // bring-up ladder, in bypass
  task automatic set_ctrl(input bit is_a, input logic [31:0] extra);
    if (is_a) begin
      tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL, ctrl_base | extra);
      tb_otne.u_apb_a.wait_status(32'h1 << tb_otne.u_apb_a.ST_CFG_BUSY, 0, 1000, "CFG_BUSY clear");
    end else begin
      tb_otne.u_apb_b.write(tb_otne.u_apb_b.CTRL, ctrl_base | extra);
      tb_otne.u_apb_b.wait_status(32'h1 << tb_otne.u_apb_b.ST_CFG_BUSY, 0, 1000, "CFG_BUSY clear");
    end
  endtask

  function automatic void expect_quiet(input bit is_a, input string step);
    string names[7] = '{
        "FEC_CORR",
        "FEC_UNCORR",
        "SM_BIP",
        "PM_BIP",
        "FAS_ERR",
        "SKEW_ERR",
        "LANE_SLIP"
    };
    foreach (names[i]) begin
      int unsigned value = is_a ? tb_otne.u_apb_a.count(names[i]) : tb_otne.u_apb_b.count(names[i]);
      if (value != 0)
        fail($sformatf(
             "instance %s CNT_%s is %0d during %s", is_a ? "A" : "B", names[i], value, step));
    end
  endfunction

  // A's own stream comes back to A's client, exact, for 64 frames
  task automatic loopback_step(input string step, input bit far_end);
    logic [31:0] status;
    tb_otne.u_sb_ba.disarm();
    tb_otne.u_sb_ba.stream = 0;
    tb_otne.u_sb_ba.last_serial = -1;
    if (far_end) set_ctrl(0, 1 << tb_otne.u_apb_b.CTRL_LPBK_FE);
    else set_ctrl(1, 1 << tb_otne.u_apb_a.CTRL_LPBK_NE);
    repeat (24 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    tb_otne.u_sb_ba.arm_strict();
    fork
      tb_otne.u_apb_a.snapshot(1);
      tb_otne.u_apb_b.snapshot(1);
    join
    repeat (64 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    fork
      tb_otne.u_apb_a.snapshot(0);
      tb_otne.u_apb_b.snapshot(0);
    join
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, status);
    $display(
        "%s: A's client got %0d exact frames of its own stream, STATUS A %08h, counters A:%s B:%s",
        step, tb_otne.u_sb_ba.strict_frames, status, tb_otne.u_apb_a.counters_text(),
        tb_otne.u_apb_b.counters_text());
    if (!tb_otne.u_sb_ba.strict || tb_otne.u_sb_ba.strict_frames < 56)
      fail($sformatf(
           "only %0d exact frames of A's own stream in 64 frames of %s",
           tb_otne.u_sb_ba.strict_frames,
           step
           ));
    if (status[4:0] != 5'b00001) fail($sformatf("STATUS A %08h during %s", status, step));
    expect_quiet(1, step);
    if (far_end) expect_quiet(0, step);
    tb_otne.u_sb_ba.disarm();
    if (far_end) set_ctrl(0, 0);
    else set_ctrl(1, 0);
    tb_otne.u_sb_ba.stream = 1;
    tb_otne.u_sb_ba.last_serial = -1;
  endtask

  task automatic bringup_ladder();
    int lane = $urandom_range(LANES - 1);
    int unsigned base[20];
    int bad = 0;
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_sb_ba.disarm();
    tb_otne.u_mon_a.disarm();
    tb_otne.u_mon_b.disarm();

    // PRBS-31 from A, checked at B
    set_ctrl(1, 1 << tb_otne.u_apb_a.CTRL_PRBS_GEN_EN);
    set_ctrl(0, 1 << tb_otne.u_apb_b.CTRL_PRBS_CHK_EN);
    repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    tb_otne.u_apb_b.read_prbs();
    base = tb_otne.u_apb_b.prbs_errors;
    repeat (32 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    tb_otne.u_apb_b.read_prbs();
    for (int p = 0; p < LANES; p++)
      if (tb_otne.u_apb_b.prbs_errors[p] != base[p])
        fail($sformatf(
             "PRBS lane %0d counted %0d errors on a clean line",
             p,
             tb_otne.u_apb_b.prbs_errors[p] - base[p]
             ));

    // one line bit error on one physical lane
    base = tb_otne.u_apb_b.prbs_errors;
    tb_otne.u_ch_ab.burst(lane, 1);
    repeat (2 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    tb_otne.u_apb_b.read_prbs();
    for (int p = 0; p < LANES; p++) begin
      int unsigned delta = tb_otne.u_apb_b.prbs_errors[p] - base[p];
      if (p == lane && (delta < 1 || delta > 3) || p != lane && delta != 0) begin
        fail($sformatf(
             "PRBS lane %0d counted %0d errors after one bit error on lane %0d", p, delta, lane));
        bad++;
      end else if (p == lane) begin
        $display("PRBS: one bit error on physical lane %0d counted %0d there and nothing elsewhere",
                 lane, delta);
      end
    end
    set_ctrl(1, 0);
    set_ctrl(0, 0);
    wait_link_up(100);

    loopback_step("near-end loopback at A", 0);
    wait_link_up(100);
    loopback_step("far-end loopback at B", 1);
    wait_link_up(100);
    repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
  endtask

  // skew at the deskew limit and beyond
  // The two extreme lanes carry no bit offset, so their skew is exactly whole lane words.
  int skew_low_lane;
  int skew_high_lane;

  task automatic set_skew_span(input int span);
    tb_otne.u_ch_ab.randomize_lanes(span - 1, 1, 1);
    skew_low_lane  = $urandom_range(LANES - 1);
    skew_high_lane = (skew_low_lane + $urandom_range(1, LANES - 1)) % LANES;
    foreach (tb_otne.u_ch_ab.skew[p]) if (tb_otne.u_ch_ab.skew[p] == 0) tb_otne.u_ch_ab.skew[p] = 1;
    tb_otne.u_ch_ab.skew[skew_low_lane] = 0;
    tb_otne.u_ch_ab.offset[skew_low_lane] = 0;
    tb_otne.u_ch_ab.skew[skew_high_lane] = span;
    tb_otne.u_ch_ab.offset[skew_high_lane] = 0;
  endtask

  task automatic skew_beyond_limit();
    logic [31:0] status;
    logic [31:0] lanes;
    int aligned_polls = 0;
    set_skew_span(121);
    $display("skew of 121 lane words: %s", tb_otne.u_ch_ab.describe());
    tb_otne.u_apb_b.snapshot(1);
    for (int n = 0; n < 60; n++) begin
      repeat (CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status);
      if (status[tb_otne.u_apb_b.ST_LANE_ALIGN]) aligned_polls++;
    end
    tb_otne.u_apb_b.read(tb_otne.u_apb_b.LANE_LOCK, lanes);
    tb_otne.u_apb_b.snapshot(0);
    $display(
        "B over 60 frames at 121 lane words: aligned in %0d polls, LANE_LOCK %05h, counters:%s",
        aligned_polls, lanes, tb_otne.u_apb_b.counters_text());
    if (aligned_polls != 0)
      fail($sformatf("B aligned in %0d of 60 polls with 121 lane words of skew", aligned_polls));
    if (tb_otne.u_apb_b.count("SKEW_ERR") == 0)
      fail("no skew error at B with 121 lane words of skew");
    if (tb_otne.u_sb_ab.lossy_matched != 0)
      fail(
          $sformatf(
          "B delivered %0d client frames with 121 lane words of skew", tb_otne.u_sb_ab.lossy_matched
          ));

    // the limit itself must work, and the clean window below runs on it
    set_skew_span(120);
    $display("skew of 120 lane words: %s", tb_otne.u_ch_ab.describe());
  endtask

  // A to B cut from SMF frame 12 to frame 0, and the frames until B's LOF clears
  task automatic cut_twenty_frames(input bit switch_slot, input int slot, output real lof_clear);
    logic [31:0] status;
    longint return_cycle;
    bit lof_seen = 0;
    lof_clear = -1;
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_mon_b.disarm();
    wait_phase_a(12);
    for (int p = 0; p < LANES; p++) tb_otne.u_ch_ab.set_cut(p, 1);
    wait_phase_a(4);

    // the header for the SMF of the return leaves in frames 14 and 15 of this one
    if (switch_slot) begin
      tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL,
                            ctrl_base | (slot << tb_otne.u_apb_a.CTRL_TX_SLOT));
      $display("A switches to slot %0d at cycle %0d, in the SMF before the return", slot,
               tb_otne.cycle);
    end
    wait_phase_a(0);
    for (int p = 0; p < LANES; p++) tb_otne.u_ch_ab.set_cut(p, 0);
    return_cycle = tb_otne.cycle;
    while (tb_otne.cycle - return_cycle < 24 * CYCLES_PER_FRAME) begin
      tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status);
      if (status[tb_otne.u_apb_b.ST_LOF]) lof_seen = 1;
      else if (lof_seen) begin
        lof_clear = real'(tb_otne.cycle - return_cycle) / CYCLES_PER_FRAME;
        break;
      end
    end
    if (!lof_seen) fail("B never showed LOF during a 20-frame cut");
    $display("cut of %.1f us returned at cycle %0d, LOF cleared at B %.1f frames later",
             20.0 * CYCLES_PER_FRAME / 425.0, return_cycle, lof_clear);
    close_window_ab(return_cycle, 64, "return");
  endtask

  // key switch in the multiframe of LOF clear
  task automatic corner_lof_switch();
    int next = 1 - tx_slot_ab;
    logic [255:0] key = random_key();
    longint unsigned start = {1'b0, 31'($urandom()), 32'($urandom())} + 1;
    logic [31:0] status;
    real first_clear;
    real second_clear;
    cut_twenty_frames(0, tx_slot_ab, first_clear);

    // both ends of the new slot loaded, A still sending under the old one
    tb_otne.u_mon_a.expect_slot = -1;
    tb_otne.u_mon_a.set_key(next, key, start);
    tb_otne.u_mon_a.load_far_key(next, key, start - 1);
    tb_otne.u_apb_b.load_key(1, next, key, start - 1);
    tb_otne.u_apb_a.load_key(0, next, key, start);
    take_baselines();

    cut_twenty_frames(1, next, second_clear);
    if (second_clear < 0 || second_clear >= SMF_FRAMES)
      fail($sformatf(
           "LOF cleared %.1f frames after the return, outside the SMF of the switch", second_clear
           ));
    repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    read_moves();
    expect_moved(0, "VERD_REPLAY", 0, 0);
    expect_moved(0, "VERD_NOKEY", 0, 0);
    expect_moved(0, "VERD_MISMATCH", 0, 0);
    tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status);
    if (status[11] != next[0])
      fail($sformatf("B STATUS %08h, receive slot %0d expected", status, next));
    tx_slot_ab = next;
  endtask

  `include "kd_tb_release_tests.svh"
  `include "kd_tb_regs_test.svh"
  `include "kd_tb_hazard_tests.svh"
  `include "kd_tb_tcm_tests.svh"
  `include "kd_tb_tcm2_tests.svh"
  `include "kd_tb_kex_tests.svh"
  `include "kd_tb_kex_msg.svh"
  `include "kd_tb_forgery_tests.svh"

  function automatic int total_errors();
    return errors + tb_otne.u_sb_ab.errors + tb_otne.u_sb_ba.errors + tb_otne.u_sb_ab.model_errors +
        tb_otne.u_sb_ba.model_errors + tb_otne.u_mon_a.errors +
        tb_otne.u_mon_b.errors + tb_otne.u_apb_a.errors + tb_otne.u_apb_b.errors + kex_errors();
  endfunction

  initial begin
    void'($value$plusargs("TEST=%s", test));

    key_ab = random_key();
    key_ba = random_key();
    aid_ab = $urandom();
    aid_ba = $urandom();
    start_ab = {1'b0, 31'($urandom()), 32'($urandom())} + 1;
    start_ba = {1'b0, 31'($urandom()), 32'($urandom())} + 1;
    tx_slot_ab = 1;
    tx_slot_ba = 1;

    case (test)
      "traffic": begin
        frames_wanted = 1024;
        smf_wanted = 64;
        tb_otne.u_ch_ab.randomize_lanes(60, 1, 1);
        tb_otne.u_ch_ba.randomize_lanes(60, 1, 1);
      end
      "clean": begin
        frames_wanted = 256;
        smf_wanted = 16;
        tb_otne.u_ch_ab.randomize_lanes(120, 1, 1);
        tb_otne.u_ch_ba.randomize_lanes(120, 1, 1);
      end
      "bypass": begin
        bypass = 1;
        frames_wanted = 256;
        smf_wanted = 16;
        tb_otne.u_ch_ab.randomize_lanes(40, 1, 1);
        tb_otne.u_ch_ba.randomize_lanes(40, 1, 1);
      end
      "rotation": begin
        frames_wanted = 320;
        smf_wanted = 20;
        switches = 4;
        tb_otne.u_ch_ab.randomize_lanes(60, 1, 1);
        tb_otne.u_ch_ba.randomize_lanes(60, 1, 1);
      end
      "preset", "dreset", "zeroize": begin
        frames_wanted = 128;
        smf_wanted = 8;
        tb_otne.u_ch_ab.randomize_lanes(60, 1, 1);
        tb_otne.u_ch_ba.randomize_lanes(60, 1, 1);
      end
      "recovery", "campaign", "header-codeword", "tag-codeword", "mfas-codeword", "empty-slot", "mfas-jump", "sof",
          "lof-switch", "dreset-config", "sec-ecc", "lane-slip", "skew-excursion", "forgery": begin
        frames_wanted = 64;
        smf_wanted = 4;
        tb_otne.u_ch_ab.randomize_lanes(60, 1, 1);
        tb_otne.u_ch_ba.randomize_lanes(60, 1, 1);
      end
      "bringup": begin
        bypass = 1;
        frames_wanted = 128;
        smf_wanted = 8;
        tb_otne.u_ch_ab.randomize_lanes(40, 1, 1);
        tb_otne.u_ch_ba.randomize_lanes(40, 1, 1);
      end
      "skew": begin
        hazard_run = 1;
        frames_wanted = 128;
        smf_wanted = 8;
        tb_otne.u_ch_ba.randomize_lanes(60, 1, 1);
      end
      "slot-drain", "key-tables", "dly-break", "slip-series": begin
        hazard_run = 1;
        frames_wanted = 64;
        smf_wanted = 4;
        if (test != "dly-break") begin
          tx_slot_ab = 0;
          tx_slot_ba = 0;
        end
        tb_otne.u_ch_ab.randomize_lanes(60, 1, 1);
        tb_otne.u_ch_ba.randomize_lanes(60, 1, 1);
      end
      "regs", "regs-presetn-status": begin
        frames_wanted = 0;
        smf_wanted = 0;
      end
      "latency": begin
        frames_wanted = 64;
        smf_wanted = 4;
        tb_otne.u_ch_ab.identity();
        tb_otne.u_ch_ba.identity();
      end
      "kex-messages", "kex-replay", "kex-faults", "kex-resets": begin
        frames_wanted = 32;
        smf_wanted = 2;
        serial_in_aps = 1;
        tb_otne.u_ch_ab.randomize_lanes(60, 1, 1);
        tb_otne.u_ch_ba.randomize_lanes(60, 1, 1);
      end
      "tcm-levels", "tcm-defects": tcm_setup();
      "tcm-dm", "tcm-dm-cut", "tti", "tti-reset", "tti-ecc", "tti-mfas-jump": tcm2_setup();
      default: $fatal(1, "unknown test %s", test);
    endcase

    // the campaign carries channel traffic, which takes the GCC bytes
    if (test == "campaign" || $test$plusargs("KEX_MSG")) serial_in_aps = 1;

    // a shorter checked window, for the gate-level and coverage runs
    if ($value$plusargs("SMFS=%d", smf_wanted)) frames_wanted = 16 * smf_wanted;
    void'($value$plusargs("FRAMES=%d", frames_wanted));
    if ($test$plusargs("TCM_TRACE")) trace_run_setup();
    $display("test %s: %0d frames and %0d SMFs each way after link-up", test, frames_wanted,
             smf_wanted);
    $display("%s", tb_otne.u_ch_ab.describe());
    $display("%s", tb_otne.u_ch_ba.describe());
    $display("keys: A to B slot %0d counter %0h, B to A slot %0d counter %0h", tx_slot_ab,
             start_ab, tx_slot_ba, start_ba);
    tb_otne.u_mon_a.aid = aid_ab;
    tb_otne.u_mon_b.aid = aid_ba;
    tb_otne.u_mon_a.set_key(tx_slot_ab, key_ab, start_ab);
    tb_otne.u_mon_b.set_key(tx_slot_ba, key_ba, start_ba);
    tb_otne.u_mon_a.set_far_end(aid_ab, tx_slot_ab, key_ab, start_ab - 1, !bypass);
    tb_otne.u_mon_b.set_far_end(aid_ba, tx_slot_ba, key_ba, start_ba - 1, !bypass);
    tb_otne.u_mon_a.verbose = $test$plusargs("VERBOSE");
    tb_otne.u_mon_b.verbose = $test$plusargs("VERBOSE");
    tb_otne.u_mon_a.bypass = bypass;
    tb_otne.u_mon_b.bypass = bypass;
    tb_otne.u_mon_a.expect_slot = switches > 0 ? -1 : tx_slot_ab;
    tb_otne.u_mon_b.expect_slot = switches > 0 ? -1 : tx_slot_ba;

    void'($value$plusargs("LOAD_PHASE=%d", load_phase));
    rx_load_only = $test$plusargs("RX_LOAD_ONLY");

    // +FULL_VALID: clients send a word on every cycle
    if ($test$plusargs("FULL_VALID")) begin
      tb_otne.u_gen_a.rate_num = tb_otne.u_gen_a.RATE_DEN;
      tb_otne.u_gen_b.rate_num = tb_otne.u_gen_b.RATE_DEN;
      $display("clients at 100 percent valid");
    end

    // +LINE_ALWAYS_VALID: clients and so both lines carry a word on every cycle, and the run
    // checks that they did
    if ($test$plusargs("LINE_ALWAYS_VALID")) begin
      hazard_run = 1;
      tb_otne.u_gen_a.rate_num = tb_otne.u_gen_a.RATE_DEN;
      tb_otne.u_gen_b.rate_num = tb_otne.u_gen_b.RATE_DEN;
      $display("both lines valid on every cycle");
    end

    // +BER=n: one bit in n flipped on every lane of both channels
    if ($value$plusargs("BER=%d", tb_otne.u_ch_ab.ber_inverse)) begin
      tb_otne.u_ch_ba.ber_inverse = tb_otne.u_ch_ab.ber_inverse;
      $display("line bit errors, one in %0d", tb_otne.u_ch_ab.ber_inverse);
    end

    // +REFERENCE: B receives from the testbench's transmitter instead of A
    if ($test$plusargs("REFERENCE")) begin
      tb_otne.use_reference = 1;
      tb_otne.u_reference.key = key_ab;
      tb_otne.u_reference.aid = aid_ab;
      tb_otne.u_reference.counter = start_ab;
      tb_otne.u_reference.slot = tx_slot_ab;
      tb_otne.u_sb_ab.stream = 2;
      $display("B receives from the testbench's reference transmitter");
    end

    if (test inside {"regs", "regs-presetn-status"}) begin
      registers_test();
      $finish;
    end

    // resets released on their own clocks
    repeat (8) @(posedge tb_otne.pclk);
    @(posedge tb_otne.clk);
    tb_otne.rst_n <= 1'b1;
    @(posedge tb_otne.pclk);
    tb_otne.presetn <= 1'b1;

    // traffic from the start, configuration alongside
    tb_otne.u_gen_a.start($urandom());
    tb_otne.u_gen_b.start($urandom());
    tb_otne.reference_enable <= tb_otne.use_reference;
    if (test == "key-tables") begin
      table_keys_setup();
      fork
        table_configure(1);
        table_configure(0);
      join
    end else begin
      fork
        configure_end(1);
        configure_end(0);
      join
    end
    $display("both ends configured at cycle %0d", tb_otne.cycle);
    line_watch = $test$plusargs("LINE_ALWAYS_VALID");
    if (test == "skew") skew_beyond_limit();

    wait_link_up(400);
    if (linked_up) begin
      // far-end BDI and the defect integration need a few frames to settle after link-up
      repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      if (test == "dreset" || test == "zeroize") begin
        open_window();
        repeat (32 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
        if (test == "dreset") datapath_reset_a();
        else zeroize_a();
        wait_link_up(400);
        repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      end
      if (test == "recovery") begin
        void'($value$plusargs("PHASE_FIRST=%d", phase_first));
        void'($value$plusargs("PHASE_COUNT=%d", phase_count));
        if ($test$plusargs("TCM_LEVELS")) tcm2_recovery_levels();
        open_window();
        recovery_sweep(phase_first, phase_count);
        repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      end
      if (test inside {"header-codeword", "tag-codeword", "mfas-codeword", "empty-slot", "mfas-jump", "sof", "lof-switch"}) begin
        open_window();
        case (test)
          "header-codeword": corner_header_codeword();
          "tag-codeword": corner_tag_codeword();
          "mfas-codeword": corner_mfas_codeword();
          "empty-slot": corner_empty_slot();
          "lof-switch": corner_lof_switch();
          "mfas-jump": begin
            corner_mfas_jump(11);
            corner_mfas_jump(0);
          end
          default: begin
            void'($value$plusargs("SOF_INDEX=%d", sof_index));
            corner_misplaced_sof(sof_index);
          end
        endcase
        repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      end
      if (test == "forgery") begin
        open_window();
        forgery_run();
        repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      end
      if (test == "bringup") bringup_ladder();
      if (test inside {"dreset-config", "sec-ecc", "lane-slip", "skew-excursion"}) run_release_test();
      if (test inside {"slot-drain", "key-tables", "dly-break", "slip-series"}) run_hazard_test();
      if (tcm_owns(test)) run_tcm_test();
      if (tcm2_owns(test)) run_tcm2_test();
      if (kex_owns(test)) begin
        run_kex_test();
        repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      end
      if (test == "campaign") begin
        void'($value$plusargs("FAULTS=%d", campaign_faults));
        open_window();
        fault_campaign();
        repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      end
    end
    if (linked_up) begin
      open_window();
      if (test == "preset") begin
        repeat (32 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
        management_reset_a();
      end
      if (switches > 0)
        fork
          rotate_keys(1, 48);
          rotate_keys(0, 40);
        join_none
      for (int frames = 0; !window_done(); frames++) begin
        if (frames > 2 * frames_wanted + 200) begin
          fail("the checked window did not fill, see the counts below");
          break;
        end
        repeat (CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      end
      report();
      fork
        check_end(1);
        check_end(0);
      join
      fork
        if ($test$plusargs("TCM_TRACE")) trace_run_check();
        if ($test$plusargs("KEX_MSG")) kex_msg_run();
      join
      if (test == "latency") report_latency();
    end

    if (hazard_run) hazard_summary();
    if (total_errors() == 0) begin
      $display(
          "KD-PASS tb_otne %s: every testbench check passed, %0d client frames and %0d SMFs each way matched the model, link up after %0d frames",
          test, frames_wanted, smf_wanted, linkup_frames);
    end else begin
      $display("KD-FAIL tb_otne %s: %0d errors", test, total_errors());
    end
    $finish;
  end

endmodule
