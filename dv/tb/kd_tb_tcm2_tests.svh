// Delay measurement, trail trace, table reset and ECC runs of the two-instance testbench
`include "kd_tb_tcm2_apb.svh"

// first byte of each level's field, TCM1 first: row 3 columns 7, 4, 1 and row 2 columns 11, 8, 5
localparam int LEVEL_FIELD_POS[6] = '{
    2 * ROW_BYTES + 6,
    2 * ROW_BYTES + 3,
    2 * ROW_BYTES + 0,
    ROW_BYTES + 10,
    ROW_BYTES + 7,
    ROW_BYTES + 4
};

function automatic bit tcm2_owns(input string name);
  return name inside {"tcm-dm", "tcm-dm-cut", "tti", "tti-reset", "tti-ecc", "tti-mfas-jump"};
endfunction

// the checked window after each run, with every level transparent again
task automatic tcm2_setup();
  frames_wanted = 32;
  smf_wanted = 2;
  if (test inside {"tcm-dm", "tcm-dm-cut"}) begin
    tb_otne.u_ch_ab.identity();
    tb_otne.u_ch_ba.identity();
  end else begin
    tb_otne.u_ch_ab.randomize_lanes(60, 1, 1);
    tb_otne.u_ch_ba.randomize_lanes(60, 1, 1);
    start_trace_tasks();
    fork
      case (test)
        "tti": tti_preload();
        "tti-reset": tti_reset_preload();
        "tti-ecc": tti_ecc_preload();
        default: tti_mfas_jump_preload();
      endcase
    join_none
  end
endtask

function automatic bit dmt(input byte unsigned pmtcm, input int level);
  return pmtcm[8-level];
endfunction

// both ends aligned and in frame and multiframe in polls a frame apart
task automatic wait_both_aligned(input int max_frames, input string what);
  logic [31:0] status_a;
  logic [31:0] status_b;
  logic [31:0] down = 32'h1E;
  int good = 0;
  for (int n = 0; n < max_frames; n++) begin
    tcm_frames(1);
    fork
      tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, status_a);
      tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status_b);
    join
    if (status_a[0] && status_b[0] && (status_a & down) == 0 && (status_b & down) == 0) good++;
    else good = 0;
    if (good == 3) return;
  end
  fail($sformatf("%s: no alignment at both ends within %0d frames (STATUS A %08h, B %08h)", what,
                 max_frames, status_a, status_b));
endtask

// Line delay of whole frames, the same both ways. A longer delay fills with zero words, so the
// receivers keep their alignment flags for a few frames of it; the wait lets them see it first.
task automatic line_delay_both(input int frames);
  tb_otne.u_ch_ab.set_line_delay(frames);
  tb_otne.u_ch_ba.set_line_delay(frames);
  $display("line delay %0d frames each way from cycle %0d", frames, tb_otne.cycle);
  tcm_frames(frames + 8);
endtask

// Port observers
// The delay figure is fixed by client port events. The line transmit ports are watched as well,
// for the DMt bits an end sends, which its own client never shows.

typedef struct {
  longint cycle;
  longint cycle0;
  byte unsigned mfas;
  byte unsigned pmtcm;
  bit ais;
} port_frame_t;

localparam int CLIENT_TX_A = 0;
localparam int CLIENT_RX_A = 1;
localparam int CLIENT_TX_B = 2;
localparam int CLIENT_RX_B = 3;
localparam int LINE_TX_A = 4;
localparam int LINE_TX_B = 5;
localparam int PORTS = 6;

// pipeline offsets of the count, client_tx to the transmit stage and receive stage to client_rx
localparam int P_TX = 24;
localparam int P_RX = 20;

port_frame_t port_log[PORTS][$];
byte unsigned scrambler_stream[];
bit ports_started = 0;

function automatic int client_tx_port(input bit is_a);
  return is_a ? CLIENT_TX_A : CLIENT_TX_B;
endfunction

function automatic int client_rx_port(input bit is_a);
  return is_a ? CLIENT_RX_A : CLIENT_RX_B;
endfunction

function automatic int line_tx_port(input bit is_a);
  return is_a ? LINE_TX_A : LINE_TX_B;
endfunction

// word 102 of every client frame, with the MFAS of its word 0
task automatic track_client_port(input int port);
  logic valid;
  logic sof;
  logic [319:0] data;
  int word = -1;
  port_frame_t entry;
  forever begin
    @(posedge tb_otne.clk);
    case (port)
      CLIENT_TX_A: begin
        valid = tb_otne.a_client_tx_valid;
        sof   = tb_otne.a_client_tx_sof;
        data  = tb_otne.a_client_tx_data;
      end
      CLIENT_RX_A: begin
        valid = tb_otne.a_client_rx_valid;
        sof   = tb_otne.a_client_rx_sof;
        data  = tb_otne.a_client_rx_data;
      end
      CLIENT_TX_B: begin
        valid = tb_otne.b_client_tx_valid;
        sof   = tb_otne.b_client_tx_sof;
        data  = tb_otne.b_client_tx_data;
      end
      default: begin
        valid = tb_otne.b_client_rx_valid;
        sof   = tb_otne.b_client_rx_sof;
        data  = tb_otne.b_client_rx_data;
      end
    endcase
    if (valid !== 1'b1) continue;
    if (sof) begin
      word = 0;
      entry.cycle0 = tb_otne.cycle;
      entry.mfas = data[319-8*MFAS_POS-:8];
    end else if (word >= 0) begin
      word++;
    end
    if (word == ROW_WORDS) begin
      entry.cycle = tb_otne.cycle;
      entry.pmtcm = data[319-16-:8];
      entry.ais = data[319-:112] == '1;
      port_log[port].push_back(entry);
    end
  end
endtask

// Line transmit: lane word 97 of a frame carries the PM&TCM byte, on a lane set by the marker
function automatic void frame_byte_place(input int pos, output int word, output int lane_step,
                                         output bit high);
  int increment = pos / 16;
  word = 8 * (increment / LANES) + (pos % 16) / 2;
  lane_step = increment % LANES;
  high = pos % 2 == 0;
endfunction

function automatic byte unsigned lane_byte(input logic [319:0] data, input int lane, input bit high);
  return high ? data[16*lane+15-:8] : data[16*lane+7-:8];
endfunction

function automatic bit fas_on_lane(input logic [319:0] w0, input logic [319:0] w1,
                                   input logic [319:0] w2, input int lane, output int marker);
  marker = w2[16*lane+7-:8];
  return w0[16*lane+:16] == 16'hF6F6 && w1[16*lane+:16] == 16'hF628 &&
      w2[16*lane+15-:8] == 8'h28 && marker < LLM_MOD && marker % LANES == lane;
endfunction

task automatic track_line_port(input int port);
  logic [319:0] history[3];
  logic [319:0] data;
  logic valid;
  bit locked = 0;
  int word = 0;
  int marker = 0;
  int mfas_word;
  int mfas_step;
  bit mfas_high;
  int pm_word;
  int pm_step;
  bit pm_high;
  port_frame_t entry;
  frame_byte_place(MFAS_POS, mfas_word, mfas_step, mfas_high);
  frame_byte_place(ROW_BYTES + 2, pm_word, pm_step, pm_high);
  entry.ais = 0;
  forever begin
    @(posedge tb_otne.clk);
    if (port == LINE_TX_A) begin
      valid = tb_otne.a_line_tx_valid;
      data  = tb_otne.a_line_tx_data;
    end else begin
      valid = tb_otne.b_line_tx_valid;
      data  = tb_otne.b_line_tx_data;
    end
    if (valid !== 1'b1) continue;
    history[0] = history[1];
    history[1] = history[2];
    history[2] = data;
    if (locked) begin
      word++;
      if (word == FRAME_WORDS) begin
        word   = 0;
        marker = (marker + 1) % LLM_MOD;
      end
    end

    // FAS of every frame, so a jump or a restart unlocks the observer
    if (!locked || word == 2) begin
      bit found = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        int seen_marker;
        if (fas_on_lane(history[0], history[1], history[2], lane, seen_marker)) begin
          found  = 1;
          marker = seen_marker;
        end
      end
      if (found) entry.cycle0 = tb_otne.cycle;
      locked = found;
      word   = 2;
      continue;
    end

    if (word == mfas_word)
      entry.mfas = lane_byte(data, (mfas_step + marker) % LANES, mfas_high) ^
          scrambler_stream[MFAS_POS];
    if (word == pm_word) begin
      entry.cycle = tb_otne.cycle;
      entry.pmtcm = lane_byte(data, (pm_step + marker) % LANES, pm_high) ^
          scrambler_stream[ROW_BYTES+2];
      port_log[port].push_back(entry);
    end
  end
endtask

task automatic start_port_observers();
  if (ports_started) return;
  ports_started = 1;
  scrambler_stream = new[FRAME_BYTES];
  foreach (scrambler_stream[i]) scrambler_stream[i] = 0;
  kd_model_pkg::kd_m_scramble(scrambler_stream);
  for (int p = 0; p < PORTS; p++)
    fork
      automatic int port = p;
      if (port < LINE_TX_A) track_client_port(port);
      else track_line_port(port);
    join_none
endtask

// first frame at or after cycle since, not ODU-AIS, whose DMt bit of level is value, -1 if none
function automatic int first_with(input int port, input longint since, input int level,
                                  input bit value);
  for (int i = 0; i < port_log[port].size(); i++)
  if (port_log[port][i].cycle >= since && !port_log[port][i].ais &&
      dmt(port_log[port][i].pmtcm, level) == value)
    return i;
  return -1;
endfunction

// MFAS of consecutive frames at a port must step by one, which also checks the descrambling;
// fewer than three frames since count as wrong
function automatic int mfas_steps_wrong(input int port, input longint since);
  int wrong = 0;
  int steps = 0;
  for (int i = 1; i < port_log[port].size(); i++)
  if (port_log[port][i-1].cycle >= since) begin
    steps++;
    if (port_log[port][i].mfas != 8'(port_log[port][i-1].mfas + 1)) wrong++;
  end
  return steps < 2 ? 1 : wrong;
endfunction

// Delay measurement figure
typedef struct {
  int expected;
  int frame0;
  int client0;
  int received;
  int far_received;
  int loop_due;
  int looped;
} dm_trace_t;

// first frame at or after cycle since with the given MFAS, -1 if none
function automatic int first_mfas(input int port, input longint since, input byte unsigned mfas);
  for (int i = 0; i < port_log[port].size(); i++)
  if (port_log[port][i].cycle >= since && port_log[port][i].mfas == mfas) return i;
  return -1;
endfunction

// The figure a measurement started at cycle since must give, from what the ports carried. A client
// receives the FAS and MFAS also in ODU-AIS frames, so received frames are found by their MFAS.
function automatic dm_trace_t dm_figure(input bit is_a, input int level, input bit value,
                                        input longint since);
  dm_trace_t t;
  int line = line_tx_port(is_a);
  int tx = client_tx_port(is_a);
  int rx = client_rx_port(is_a);
  int far_tx = client_tx_port(!is_a);
  int far_rx = client_rx_port(!is_a);
  int far_line = line_tx_port(!is_a);
  longint r;
  t = '{-1, -1, -1, -1, -1, -1, -1};

  // frame 0: the first frame on the line with the new bit, and the client frame it came from
  t.frame0 = first_with(line, since, level, value);
  if (t.frame0 < 0) return t;
  for (int i = 0; i < port_log[tx].size(); i++)
  if (port_log[tx][i].mfas == port_log[line][t.frame0].mfas &&
      port_log[tx][i].cycle <= port_log[line][t.frame0].cycle)
    t.client0 = i;
  if (t.client0 < 0) return t;

  // The far end loops the bit back in the first frame whose word 102 leaves its transmit stage two
  // cycles after the word 0 that confirms frame 0 has left its receive stage.
  t.far_received = first_mfas(far_rx, port_log[line][t.frame0].cycle, port_log[line][t.frame0].mfas);
  if (t.far_received >= 0 && t.far_received + 1 < port_log[far_rx].size()) begin
    longint confirmed = port_log[far_rx][t.far_received+1].cycle0 - P_RX;
    for (int i = 0; i < port_log[far_tx].size() && t.loop_due < 0; i++)
    if (port_log[far_tx][i].cycle + P_TX >= confirmed + 2) t.loop_due = i;
  end
  t.looped = first_with(far_line, port_log[line][t.frame0].cycle, level, value);
  if (t.looped < 0) return t;

  // the count: frames f >= 1 with t(f) + P_TX <= r - P_RX
  t.received = first_mfas(rx, port_log[far_line][t.looped].cycle, port_log[far_line][t.looped].mfas);
  if (t.received < 0) return t;
  r = port_log[rx][t.received].cycle;
  t.expected = 0;
  for (int i = t.client0 + 1; i < port_log[tx].size(); i++)
  if (port_log[tx][i].cycle + P_TX <= r - P_RX) t.expected++;
  return t;
endfunction

// one measurement: start, wait for DONE or FAILED, and the figure against the ports
task automatic dm_measure(input bit is_a, input int level, input int max_frames, input string what,
                          output int result, output bit failed);
  logic [31:0] status;
  longint since;
  bit value;
  dm_trace_t t;
  int frames_taken = 0;
  string name = is_a ? "A" : "B";
  int line = line_tx_port(is_a);
  int far_rx = client_rx_port(!is_a);
  int far_tx = client_tx_port(!is_a);
  int far_line = line_tx_port(!is_a);
  result = -1;
  failed = 0;

  // a level free of trail signal fail, and the value now sent, which the start inverts
  for (int n = 0; n < 64; n++) begin
    level_status(is_a, level, status);
    if (!status[LS_TSF]) break;
    tcm_frames(1);
  end
  if (status[LS_TSF])
    fail($sformatf("%s: %s level %0d status%s before the start", what, name, level,
                   level_status_text(status)));
  since = tb_otne.cycle;
  wait (port_log[line].size() > 0 && port_log[line][$].cycle >= since);
  value = !dmt(port_log[line][$].pmtcm, level);
  since = tb_otne.cycle;
  dm_start(is_a, level);
  level_status(is_a, level, status);
  if (!status[LS_DM_RUNNING] && !status[LS_DM_DONE] && !status[LS_DM_FAILED])
    fail($sformatf("%s: %s level %0d status%s right after the start", what, name, level,
                   level_status_text(status)));

  do begin
    tcm_frames(1);
    frames_taken++;
    level_status(is_a, level, status);
  end while (!status[LS_DM_DONE] && !status[LS_DM_FAILED] && frames_taken < max_frames);
  failed = status[LS_DM_FAILED];
  if (status[LS_DM_RUNNING])
    fail($sformatf("%s: %s level %0d still running after %0d frames (status%s)", what, name, level,
                   frames_taken, level_status_text(status)));
  dm_result(is_a, level, result);
  tcm_frames(2);
  t = dm_figure(is_a, level, value, since);
  $display(
      "%s: %s level %0d value %0d: status%s, result %0d, ports give %0d (frame 0 MFAS %02x, far end looped MFAS %02x, due %02x)",
      what, name, level, value, level_status_text(status), result, t.expected,
      t.frame0 >= 0 ? port_log[line][t.frame0].mfas : 0,
      t.looped >= 0 ? port_log[far_line][t.looped].mfas : 0,
      t.loop_due >= 0 ? port_log[far_tx][t.loop_due].mfas : 0);
  if (t.frame0 < 0 || t.client0 < 0)
    fail($sformatf("%s: %s sent no frame with the new DMt%0d", what, name, level));
  else if (t.far_received < 0)
    fail($sformatf("%s: the far client never received frame 0 (MFAS %02x)", what,
                   port_log[line][t.frame0].mfas));
  else if (!port_log[far_rx][t.far_received].ais &&
           dmt(port_log[far_rx][t.far_received].pmtcm, level) != value)
    fail($sformatf("%s: the far client received frame 0 (MFAS %02x) without the new DMt%0d", what,
                   port_log[line][t.frame0].mfas, level));

  // the far end loops the raw bit, with no persistence, in the frame the specification gives
  if (t.looped < 0 || t.loop_due < 0)
    fail($sformatf("%s: the far end never looped DMt%0d = %0d back", what, level, value));
  else if (port_log[far_line][t.looped].mfas != port_log[far_tx][t.loop_due].mfas)
    fail($sformatf("%s: the far end looped DMt%0d back from MFAS %02x, the specification gives %02x",
                   what, level, port_log[far_line][t.looped].mfas, port_log[far_tx][t.loop_due].mfas));

  if (status[LS_DM_DONE] && result != t.expected)
    fail($sformatf("%s: %s level %0d measured %0d frames, the ports give %0d", what, name, level,
                   result, t.expected));
  if (!status[LS_DM_DONE] && result != 0)
    fail($sformatf("%s: %s level %0d reads result %0d without DM_DONE", what, name, level, result));
endtask

// levels of both ends for a measurement: the measuring end originates, the far end loops back
task automatic dm_levels(input int level_a, input int level_b);
  level_config(1, level_a, level_ctrl(1, RX_MONITOR, DM_ORIGINATE, 0, 0, 0, TIM_OFF));
  level_config(0, level_a, level_ctrl(1, RX_MONITOR, DM_LOOPBACK, 0, 0, 0, TIM_OFF));
  level_config(0, level_b, level_ctrl(1, RX_MONITOR, DM_ORIGINATE, 0, 0, 0, TIM_OFF));
  level_config(1, level_b, level_ctrl(1, RX_MONITOR, DM_LOOPBACK, 0, 0, 0, TIM_OFF));
endtask

// every level transparent, no table valid, sticky bits cleared, so the common window can run
task automatic tcm2_quiet();
  for (int is_a = 0; is_a < 2; is_a++) begin
    for (int level = 1; level <= 6; level++) level_config(is_a, level, 0);
    layer_tim_config(is_a, LAYER_SM, 0, TIM_OFF);
    layer_tim_config(is_a, LAYER_PM, 0, TIM_OFF);
    for (int layer = 0; layer < 8; layer++) begin
      if (layer != LAYER_PM) tti_validate(is_a, TABLE_TX, layer, 0);
      tti_validate(is_a, TABLE_EXPECTED, layer, 0);
    end
  end
  for (int stream = 0; stream < 2; stream++) begin
    kd_tcm_path path = get_tcm_path(stream);
    path.source = 0;
    path.sink = 0;
    path.dm_own = 0;
    path.sm_trace = 0;
  end
  tcm_frames(4);
  tcm_alarms_clear(1);
  tcm_alarms_clear(0);
endtask

// test-tb-tcm-dm
task automatic tcm_dm_test();
  int delays[3] = '{0, 1, 100};
  int result_a[3];
  int result_b[3];
  bit failed_a;
  bit failed_b;
  logic [31:0] status;
  start_port_observers();
  dm_levels(1, 2);
  tcm_frames(4);

  foreach (delays[d]) begin
    if (delays[d] != 0) begin
      line_delay_both(delays[d]);
      wait_both_aligned(200 + 2 * delays[d], $sformatf("line delay %0d", delays[d]));
      tcm_frames(4);
    end
    if (mfas_steps_wrong(LINE_TX_A, tb_otne.cycle - 4 * CYCLES_PER_FRAME) != 0)
      fail("the observer of A's line reads MFAS steps other than one");

    // both ends measure at once, A on level 1 and B on level 2
    fork
      dm_measure(1, 1, 2 * delays[d] + 40, $sformatf("delay %0d", delays[d]), result_a[d],
                 failed_a);
      dm_measure(0, 2, 2 * delays[d] + 40, $sformatf("delay %0d", delays[d]), result_b[d],
                 failed_b);
      // a second start while A's runs is refused, and so is a start on a level in pass mode
      if (delays[d] == 100) begin
        tcm_frames(20);
        dm_start_refused(1, 1, "a second start while A's measurement runs");
        level_status(1, 1, status);
        if (!status[LS_DM_RUNNING] || status[LS_DM_DONE] || status[LS_DM_FAILED])
          fail($sformatf("a second start on A level 1 while it runs left status%s",
                         level_status_text(status)));
        dm_start_refused(1, 3, "a start on a level in pass mode");
        dm_start_refused(1, 2, "a start on a level in loopback mode");
        level_status(1, 3, status);
        if (status[LS_DM_RUNNING] || status[LS_DM_DONE] || status[LS_DM_FAILED])
          fail($sformatf("a start on A level 3 in pass mode gave status%s",
                         level_status_text(status)));
      end
    join
    if (failed_a || failed_b)
      fail($sformatf("delay %0d: a measurement on a clean line failed", delays[d]));
    $display("KD-TCM-DM line delay %0d frames each way: A measures %0d frames, B %0d", delays[d],
             result_a[d], result_b[d]);

    // the line's share is 2D, and the two blocks with the far end's wait add one to three frames
    if (result_a[d] < 2 * delays[d] + 1 || result_a[d] > 2 * delays[d] + 3 ||
        result_b[d] < 2 * delays[d] + 1 || result_b[d] > 2 * delays[d] + 3)
      fail($sformatf("delay %0d each way measured %0d (A) and %0d (B), outside %0d to %0d",
                     delays[d], result_a[d], result_b[d], 2 * delays[d] + 1, 2 * delays[d] + 3));
  end

  // the line delay back to zero, then the common window with every level transparent
  line_delay_both(0);
  wait_both_aligned(200, "line delay back to 0");
  tcm2_quiet();
endtask

// poll a level through a cut, so a defect of a frame or two is seen too
task automatic poll_level_defects(input bit is_a, input int level, input int frames, input string what);
  logic [31:0] status;
  for (int n = 0; n < 2 * frames; n++) begin
    repeat (CYCLES_PER_FRAME / 2) @(posedge tb_otne.clk);
    level_status(is_a, level, status);
    if (status[LS_LTC] || status[LS_OCI] || status[LS_LCK] || status[LS_BDI]) begin
      fail($sformatf("%s: %s level %0d status%s", what, is_a ? "A" : "B", level,
                     level_status_text(status)));
      return;
    end
  end
endtask

// test-tb-tcm-dm-cut: A measures on level 1 with B looping back, both ends sink level 1
localparam int CUT_DELAY_FRAMES = 10;

task automatic cut_lanes(input bit to_b, input bit on);
  for (int p = 0; p < LANES; p++)
  if (to_b) tb_otne.u_ch_ab.set_cut(p, on);
  else tb_otne.u_ch_ba.set_cut(p, on);
endtask

task automatic dm_cut_case(input bit near);
  logic [31:0] status;
  longint since;
  longint returned;
  bit value;
  int result;
  dm_trace_t t;
  string what = near ? "cut at the measuring end" : "cut at the looping end";

  // The new value is 0, as the fill's DMt1 is, so a fill frame taken as data would end it.
  since = tb_otne.cycle;
  wait (port_log[LINE_TX_A].size() > 0 && port_log[LINE_TX_A][$].cycle >= since);
  value = !dmt(port_log[LINE_TX_A][$].pmtcm, 1);
  if (value != 0) fail($sformatf("%s: the measurement would look for DMt1 = 1", what));
  tcm_alarms_clear(near);
  since = tb_otne.cycle;
  dm_start(1, 1);

  // cut while the new value is on the line, before the far end has it
  wait (first_with(LINE_TX_A, since, 1, value) >= 0);
  tcm_frames(CUT_DELAY_FRAMES / 2);
  cut_lanes(!near, 1);
  $display("%s: lanes to %s cut at cycle %0d", what, near ? "A" : "B", tb_otne.cycle);
  poll_level_defects(near, 1, 17, $sformatf("%s, during the cut", what));
  cut_lanes(!near, 0);
  returned = tb_otne.cycle;
  $display("%s: lanes back at cycle %0d", what, returned);
  wait_both_aligned(200, what);
  poll_level_defects(near, 1, 2 * CUT_DELAY_FRAMES + 8, $sformatf("%s, after the return", what));

  tcm_read(near, TCM_ALARM1, status);
  if (status[LS_LTC] || status[LS_LCK] || status[LS_OCI] || status[LS_BDI])
    fail($sformatf("%s: %s TCM_ALARM1 %08h, no LTC, LCK, OCI or BDI expected", what,
                   near ? "A" : "B", status));
  level_status(1, 1, status);
  dm_result(1, 1, result);
  t = dm_figure(1, 1, value, since);
  $display("%s: A level 1 status%s, result %0d, ports give %0d", what, level_status_text(status),
           result, t.expected);
  if (near) begin
    if (!status[LS_DM_FAILED] || status[LS_DM_DONE] || status[LS_DM_RUNNING] || result != 0)
      fail($sformatf("%s: A level 1 status%s and result %0d, FAILED and no result expected", what,
                     level_status_text(status), result));
  end else begin
    // the looping end holds its bit through the cut, so the measurement ends only after the return
    if (t.looped >= 0 && port_log[LINE_TX_B][t.looped].cycle < returned)
      fail($sformatf("%s: B looped DMt1 = %0d back at cycle %0d, before the lanes returned", what,
                     value, port_log[LINE_TX_B][t.looped].cycle));
    if (!status[LS_DM_DONE] || result != t.expected)
      fail($sformatf("%s: A level 1 status%s and result %0d, DONE with %0d expected", what,
                     level_status_text(status), result, t.expected));
    if (result <= (returned - since) / CYCLES_PER_FRAME)
      fail($sformatf("%s: A reports %0d frames, no longer than the cut", what, result));
  end
endtask

task automatic tcm_dm_cut_test();
  int result;
  bit failed;
  start_port_observers();
  for (int is_a = 0; is_a < 2; is_a++)
    level_config(is_a, 1, level_ctrl(1, RX_SINK, is_a ? DM_ORIGINATE : DM_LOOPBACK, 0, 1, 0,
                                     TIM_OFF));
  line_delay_both(CUT_DELAY_FRAMES);
  wait_both_aligned(200, "line delay");
  tcm_frames(8);

  // a clean figure, then a cut at each end, each followed by a clean figure
  dm_measure(1, 1, 2 * CUT_DELAY_FRAMES + 40, "before the cuts", result, failed);
  dm_cut_case(1);
  dm_measure(1, 1, 2 * CUT_DELAY_FRAMES + 40, "after the cut at A", result, failed);
  if (failed) fail("the measurement after the cut at A failed");
  dm_cut_case(0);
  dm_measure(1, 1, 2 * CUT_DELAY_FRAMES + 40, "after the cut at B", result, failed);
  if (failed) fail("the measurement after the cut at B failed");
  $display("KD-TCM-DM-CUT line delay %0d frames each way, %0d frames after both cuts",
           CUT_DELAY_FRAMES, result);
  line_delay_both(0);
  wait_both_aligned(200, "line delay back to 0");
  tcm2_quiet();
endtask

// Trail traces
// A 16-byte SAPI and DAPI start with a NUL, as G.709 clause 15.2 gives them, and the operator
// bytes are arbitrary.

byte unsigned tx_trace[2][8][64];
bit tx_trace_valid[2][8];
bit tx_trace_zero[2][8][64];
bit tx_level_sourced[2][8];
int trace_bytes_checked[2];
int trace_bytes_wrong[2];
bit trace_check_on[2];
longint trace_settle_until[2];
int last_line_mfas[2] = '{-1, -1};
bit pm_trace_on[2];
byte unsigned pm_trace[2][64];

function automatic void make_trace(output byte unsigned trace[64], input int seed_layer,
                                   input bit is_a);
  string sapi = $sformatf("KDA%0d-%s-SAPI", seed_layer, is_a ? "A" : "B");
  string dapi = $sformatf("KDD%0d-%s-DAPI", seed_layer, is_a ? "A" : "B");
  foreach (trace[i]) trace[i] = $urandom();
  trace[0]  = 0;
  trace[16] = 0;
  for (int i = 1; i < 16; i++) trace[i] = i <= sapi.len() ? sapi[i-1] : 8'h20;
  for (int i = 17; i < 32; i++) trace[i] = i - 16 <= dapi.len() ? dapi[i-17] : 8'h20;
endfunction

// frame position of a layer's trace byte: 0 SM, 1 PM, 2..7 TCM1..TCM6
function automatic int layer_pos(input int layer);
  if (layer == LAYER_SM) return SM_TTI_POS;
  if (layer == LAYER_PM) return PM_TTI_POS;
  return LEVEL_FIELD_POS[layer-2];
endfunction

// A client frame is patched when it starts, long before its third row leaves, and the
// scoreboards read the same frame object, so they expect the patched byte.
function automatic void patch_client_frame(input bit is_a, kd_frame frame);
  if (pm_trace_on[is_a]) frame.b[PM_TTI_POS] = pm_trace[is_a][frame.b[MFAS_POS]&63];
endfunction

// the client of one end sends a PM trace
task automatic patch_clients();
  kd_frame last_a = null;
  kd_frame last_b = null;
  forever begin
    @(posedge tb_otne.clk);
    if (tb_otne.u_gen_a.current != null && tb_otne.u_gen_a.current != last_a) begin
      last_a = tb_otne.u_gen_a.current;
      patch_client_frame(1, last_a);
    end
    if (tb_otne.u_gen_b.current != null && tb_otne.u_gen_b.current != last_b) begin
      last_b = tb_otne.u_gen_b.current;
      patch_client_frame(0, last_b);
    end
  end
endtask

// every trace byte an end sends, from the line monitor's descrambled frame
task automatic check_line_traces(input bit is_a);
  int seen = is_a ? tb_otne.u_mon_a.frames_seen : tb_otne.u_mon_b.frames_seen;
  int losses = is_a ? tb_otne.u_mon_a.grid_losses : tb_otne.u_mon_b.grid_losses;
  byte unsigned f[];
  forever begin
    int now;
    int now_losses;
    int mfas;
    @(negedge tb_otne.clk);
    now = is_a ? tb_otne.u_mon_a.frames_seen : tb_otne.u_mon_b.frames_seen;
    now_losses = is_a ? tb_otne.u_mon_a.grid_losses : tb_otne.u_mon_b.grid_losses;
    if (now == seen) continue;
    seen = now;
    if (now_losses != losses) begin
      losses = now_losses;
      last_line_mfas[is_a] = -1;
      continue;
    end
    if (is_a) f = tb_otne.u_mon_a.f;
    else f = tb_otne.u_mon_b.f;
    mfas = f[MFAS_POS] & 63;
    last_line_mfas[is_a] = mfas;
    if (!trace_check_on[is_a] || tb_otne.cycle < trace_settle_until[is_a]) continue;
    for (int layer = 0; layer < 8; layer++) begin
      byte unsigned want;
      byte unsigned got;
      if (layer == LAYER_PM || (layer != LAYER_SM && !tx_level_sourced[is_a][layer])) continue;
      want = tx_trace_valid[is_a][layer] && !tx_trace_zero[is_a][layer][mfas] ?
          tx_trace[is_a][layer][mfas] : 8'h00;
      got = f[layer_pos(layer)];
      trace_bytes_checked[is_a]++;
      if (got != want) begin
        trace_bytes_wrong[is_a]++;
        if (trace_bytes_wrong[is_a] <= 4)
          fail($sformatf("%s sends trace byte %02x for layer %0d at MFAS %02x, the table gives %02x",
                         is_a ? "A" : "B", got, layer, f[MFAS_POS], want));
      end
    end
  end
endtask

// Both resets fall just after time zero, and the register map refuses an access that completes on
// the first two pclk edges after presetn rises.
task automatic wait_resets_released();
  wait (tb_otne.rst_n === 1'b0);
  wait (tb_otne.presetn === 1'b1 && tb_otne.rst_n === 1'b1);
  repeat (4) @(posedge tb_otne.pclk);
endtask

bit trace_tasks_started = 0;
bit tables_loaded = 0;
longint traces_started_at[2];

task automatic start_trace_tasks();
  if (trace_tasks_started) return;
  trace_tasks_started = 1;
  fork
    patch_clients();
    check_line_traces(1);
    check_line_traces(0);
  join_none
endtask

// A validation, a mode change or a table write takes effect from a fetch or a frame boundary the
// testbench cannot see, so the line check skips the frames of the next two frame times.
function automatic void traces_change(input bit is_a);
  trace_settle_until[is_a] = tb_otne.cycle + 2 * CYCLES_PER_FRAME;
endfunction

// until the frame with MFAS[5:0] = mfas has left an end
task automatic wait_line_mfas(input bit is_a, input int mfas);
  while (last_line_mfas[is_a] != mfas) @(negedge tb_otne.clk);
  while (last_line_mfas[is_a] == mfas) @(negedge tb_otne.clk);
endtask

// load and validate the transmit trace of a layer, and keep it for the line check
task automatic source_trace(input bit is_a, input int layer);
  make_trace(tx_trace[is_a][layer], layer, is_a);
  tti_write_layer(is_a, TABLE_TX, layer, tx_trace[is_a][layer]);
  tti_validate(is_a, TABLE_TX, layer, 1);
  tx_trace_valid[is_a][layer] = 1;
  traces_change(is_a);
endtask

// the expected SAPI and DAPI at the far end, either equal to what is sent or differing in one byte
task automatic expect_trace(input bit at_a, input int layer, input bit sapi_equal,
                            input bit dapi_equal);
  byte unsigned sent[64];
  byte unsigned want[64];
  if (layer == LAYER_PM) sent = pm_trace[!at_a];
  else sent = tx_trace[!at_a][layer];
  want = sent;
  if (!sapi_equal) want[5] ^= 8'h01;
  if (!dapi_equal) want[21] ^= 8'h01;
  tti_write_layer(at_a, TABLE_EXPECTED, layer, want);
  tti_validate(at_a, TABLE_EXPECTED, layer, 1);
endtask

function automatic bit tim_due(input int mode, input bit sapi_equal, input bit dapi_equal);
  case (mode)
    TIM_SAPI: return !sapi_equal;
    TIM_DAPI: return !dapi_equal;
    TIM_BOTH: return !sapi_equal || !dapi_equal;
    default: return 0;
  endcase
endfunction

// wait for the accepted-valid bits of the layers in mask at one end
task automatic wait_accepted(input bit is_a, input logic [7:0] mask, input int max_frames,
                             input longint since, output int frames_taken);
  logic [31:0] status;
  frames_taken = -1;
  for (int n = 0; n < max_frames; n++) begin
    tcm_frames(1);
    tcm_read(is_a, TTI_STATUS, status);
    if ((status[TS_RX_VALID+:8] & mask) == mask) begin
      frames_taken = (tb_otne.cycle - since) / CYCLES_PER_FRAME;
      return;
    end
  end
  fail($sformatf("%s: accepted traces %02x of %02x after %0d frames", is_a ? "A" : "B",
                 status[TS_RX_VALID+:8], mask, max_frames));
endtask

// test-tb-tti
// Each end receives SM, PM, TCM1 and TCM2 from the other. Per layer a compare mode and whether the
// expected SAPI and DAPI match. The first plan covers two modes of each layer kind at each end, a
// change of mode then covers the other two, and a layer in SAPI or DAPI mode meets a mismatch in the
// field it does not compare.
typedef struct {
  int mode;
  bit sapi_equal;
  bit dapi_equal;
} tim_case_t;

tim_case_t tim_plan[2][4];
localparam int TIM_LAYERS = 4;

function automatic logic [7:0] tim_planned(input bit is_a);
  logic [7:0] due = 0;
  for (int layer = 0; layer < TIM_LAYERS; layer++)
    due[layer] = tim_due(tim_plan[is_a][layer].mode, tim_plan[is_a][layer].sapi_equal,
                         tim_plan[is_a][layer].dapi_equal);
  return due;
endfunction

// TIM follows a change at the next acceptance, at most 65 frames after the change has landed
task automatic wait_tim(input int max_frames, input string what);
  logic [31:0] status_a;
  logic [31:0] status_b;
  for (int n = 0; n <= max_frames; n++) begin
    tcm_read(1, TTI_STATUS, status_a);
    tcm_read(0, TTI_STATUS, status_b);
    if (status_a[TS_TIM+:8] == tim_planned(1) && status_b[TS_TIM+:8] == tim_planned(0)) begin
      $display("%s: TIM as planned after %0d frames (A %02x, B %02x)", what, n,
               status_a[TS_TIM+:8], status_b[TS_TIM+:8]);
      return;
    end
    if (n < max_frames) tcm_frames(1);
  end
  fail($sformatf("%s: TIM at A %02x and B %02x after %0d frames, the compare modes give %02x and %02x",
                 what, status_a[TS_TIM+:8], status_b[TS_TIM+:8], max_frames, tim_planned(1),
                 tim_planned(0)));
endtask

// tables, levels and compare modes of one end, loaded while the link comes up
task automatic tti_preload_end(input bit is_a);
  tcm_status_wait(is_a, 32'h1 << tb_otne.u_apb_a.ST_DP_READY, 32'h1 << tb_otne.u_apb_a.ST_DP_READY,
                  1000, "DP_READY");
  source_trace(is_a, LAYER_SM);
  for (int layer = 2; layer < TIM_LAYERS; layer++) begin
    source_trace(is_a, layer);
    level_config(is_a, layer - 1, level_ctrl(1, RX_MONITOR, DM_PASS, 0, 0, 0,
                                             tim_plan[is_a][layer].mode));
    tx_level_sourced[is_a][layer] = 1;
    traces_change(is_a);
  end
  traces_started_at[is_a] = tb_otne.cycle;
  for (int layer = 0; layer < TIM_LAYERS; layer++) begin
    expect_trace(is_a, layer, tim_plan[is_a][layer].sapi_equal, tim_plan[is_a][layer].dapi_equal);
    if (layer < 2) layer_tim_config(is_a, layer, 0, tim_plan[is_a][layer].mode);
  end
endtask

task automatic tti_preload();
  // B receives the first row, A the second; layers SM, PM, TCM1, TCM2
  tim_plan[0] = '{'{TIM_DAPI, 1, 0}, '{TIM_SAPI, 0, 1}, '{TIM_SAPI, 0, 1}, '{TIM_BOTH, 1, 0}};
  tim_plan[1] = '{'{TIM_SAPI, 1, 0}, '{TIM_DAPI, 0, 1}, '{TIM_OFF, 0, 0}, '{TIM_DAPI, 0, 1}};
  for (int is_a = 0; is_a < 2; is_a++) begin
    kd_tcm_path path = get_tcm_path(is_a ? 0 : 1);
    make_trace(pm_trace[is_a], LAYER_PM, is_a);
    pm_trace_on[is_a] = 1;
    path.source = 6'h03;
    path.sm_trace = 1;
  end
  wait_resets_released();
  fork
    tti_preload_end(1);
    tti_preload_end(0);
  join
  trace_check_on = '{1, 1};
  tables_loaded = 1;
  $display("trail trace tables of both ends loaded at cycle %0d", tb_otne.cycle);
endtask

task automatic tti_test();
  logic [31:0] status;
  int ais_before;

  expect_no_tti_ecc(1, "A after its first table loads");
  expect_no_tti_ecc(0, "B after its first table loads");

  // three identical multiframes, so never before the third has ended
  ais_before = tb_otne.u_sb_ab.ais_frames + tb_otne.u_sb_ba.ais_frames;
  tcm_write(1, tb_otne.u_apb_a.ALARM, 32'h100);
  tcm_write(0, tb_otne.u_apb_b.ALARM, 32'h100);
  fork
    begin
      int taken;
      wait_accepted(1, 8'h0F, 5 * 64, traces_started_at[0], taken);
      $display("A accepted its four traces %0d frames after B's were complete", taken);
      if (taken >= 0 && taken < 3 * 64 - 4)
        fail($sformatf("A accepted traces %0d frames after they started", taken));
    end
    begin
      int taken;
      wait_accepted(0, 8'h0F, 5 * 64, traces_started_at[1], taken);
      $display("B accepted its four traces %0d frames after A's were complete", taken);
      if (taken >= 0 && taken < 3 * 64 - 4)
        fail($sformatf("B accepted traces %0d frames after they started", taken));
    end
  join
  tcm_frames(2);

  // TIM as planned, and the accepted traces read back through the window
  wait_tim(0, "first acceptance");
  for (int is_a = 0; is_a < 2; is_a++)
    for (int layer = 0; layer < TIM_LAYERS; layer++) begin
      byte unsigned sent[64];
      if (layer == LAYER_PM) sent = pm_trace[!is_a];
      else sent = tx_trace[!is_a][layer];
      tti_check_layer(is_a, TABLE_ACCEPTED, layer, sent, "accepted");
    end

  // second modes: OFF clears at once, the others show at the next acceptance
  tim_plan[1][LAYER_SM].mode = TIM_BOTH;
  tim_plan[1][LAYER_PM].mode = TIM_BOTH;
  tim_plan[1][2].mode = TIM_DAPI;
  tim_plan[1][3].mode = TIM_SAPI;
  tim_plan[0][LAYER_SM].mode = TIM_OFF;
  tim_plan[0][LAYER_PM].mode = TIM_OFF;
  tim_plan[0][3].mode = TIM_SAPI;
  for (int is_a = 0; is_a < 2; is_a++) begin
    for (int layer = LAYER_SM; layer <= LAYER_PM; layer++)
      layer_tim_config(is_a, layer, 0, tim_plan[is_a][layer].mode);
    level_config(is_a, 2, level_ctrl(1, RX_MONITOR, DM_PASS, 0, 0, 0, tim_plan[is_a][3].mode));
  end
  level_config(1, 1, level_ctrl(1, RX_MONITOR, DM_PASS, 0, 0, 0, tim_plan[1][2].mode));
  wait_tim(68, "second modes");

  // no action was on, so no ODU-AIS and no BDI came from any of these
  if (tb_otne.u_sb_ab.ais_frames + tb_otne.u_sb_ba.ais_frames != ais_before)
    fail("ODU-AIS on a client while every TIM action was off");
  for (int is_a = 0; is_a < 2; is_a++) begin
    tcm_read(is_a, tb_otne.u_apb_a.ALARM, status);
    if (status[8])
      fail($sformatf("%s ALARM %08h: SM BDI with every TIM action off", is_a ? "A" : "B", status));
    for (int level = 1; level <= 2; level++) begin
      tcm_read(is_a, TCM_ALARM1 + 4 * (level - 1), status);
      if (status[LS_BDI] || status[LS_TSF])
        fail($sformatf("%s TCM_ALARM%0d %08h: BDI or TSF with every TIM action off",
                       is_a ? "A" : "B", level, status));
    end
  end

  // the actions one at a time: SM and PM at A, then B's TCM1 as a sink and as a monitor
  tim_action_case(1, LAYER_SM, 0, 0, 0, 1, 1, "SM TIM at A with its action");
  tim_action_case(1, LAYER_PM, 0, 0, 0, 1, 0, "PM TIM at A with its action");
  tim_action_case(0, 2, RX_SINK, 1, 1, 1, 1, "TCM1 sink TIM at B with ODU-AIS and BDI");
  tim_action_case(0, 2, RX_SINK, 0, 0, 0, 0, "TCM1 sink TIM at B with both enables off");
  tim_action_case(0, 2, RX_SINK, 0, 1, 0, 1, "TCM1 sink TIM at B with BDI alone");
  tim_action_case(0, 2, RX_MONITOR, 1, 1, 0, 0, "TCM1 monitor TIM at B with both enables");

  if (trace_bytes_checked[1] == 0 || trace_bytes_checked[0] == 0)
    fail("no transmitted trace byte was checked");
  $display("KD-TTI %0d and %0d trace bytes checked on the lines of A and B, %0d and %0d wrong",
           trace_bytes_checked[1], trace_bytes_checked[0], trace_bytes_wrong[1],
           trace_bytes_wrong[0]);
  expect_no_tti_ecc(1, "A at the end");
  expect_no_tti_ecc(0, "B at the end");
  trace_check_on = '{0, 0};
  pm_trace_on = '{0, 0};
  tcm2_quiet();
endtask

// One layer's TIM action at one end, which must give ODU-AIS and BDI as its enables say. The layer
// already declares TIM in its planned mode, so only TIM_ACT and the enables change.
task automatic tim_action_case(input bit is_a, input int layer, input int rx_mode, input bit ais_en,
                               input bit bdi_en, input bit ais_due, input bit bdi_due,
                               input string what);
  int ais_before;
  int ais_seen;
  logic [31:0] status;
  logic [31:0] far;
  bit bdi_seen = 0;
  bit tsf_seen = 0;
  int mode = tim_plan[is_a][layer].mode;

  tcm_read(is_a, TTI_STATUS, status);
  if (!status[TS_TIM+layer]) fail($sformatf("%s: no TIM before the action", what));
  if (layer >= 2)
    level_config(is_a, layer - 1, level_ctrl(1, rx_mode, DM_PASS, ais_en, bdi_en, 1, mode));
  else layer_tim_config(is_a, layer, 1, mode);
  ais_before = is_a ? tb_otne.u_sb_ba.ais_frames : tb_otne.u_sb_ab.ais_frames;
  for (int n = 0; n < 9; n++) begin
    tcm_frames(1);
    if (layer == LAYER_SM || layer == LAYER_PM) begin
      tcm_read(!is_a, tb_otne.u_apb_a.STATUS, far);
      if (far[8]) bdi_seen = 1;
    end else begin
      level_status(!is_a, layer - 1, far);
      if (far[LS_BDI]) bdi_seen = 1;
      level_status(is_a, layer - 1, status);
      if (status[LS_TSF]) tsf_seen = 1;
    end
  end
  ais_seen = (is_a ? tb_otne.u_sb_ba.ais_frames : tb_otne.u_sb_ab.ais_frames) - ais_before;
  $display("%s: %0d ODU-AIS frames at the client, BDI at the far end %0d, TSF %0d", what, ais_seen,
           bdi_seen, tsf_seen);
  if ((ais_seen > 0) != ais_due)
    fail($sformatf("%s: %0d ODU-AIS frames at the client, %s expected", what, ais_seen,
                   ais_due ? "some" : "none"));
  if (bdi_seen != bdi_due)
    fail($sformatf("%s: BDI at the far end %0d, %0d expected", what, bdi_seen, bdi_due));
  if (layer >= 2 && !tsf_seen) fail($sformatf("%s: no TSF", what));

  // the action off again, and the far BDI gone before the next case
  if (layer >= 2)
    level_config(is_a, layer - 1, level_ctrl(1, RX_MONITOR, DM_PASS, 0, 0, 0, mode));
  else layer_tim_config(is_a, layer, 0, mode);
  tcm_frames(7);
endtask

// test-tb-tti-reset
// A sources SM and TCM1 traces, B compares them with TIM actions on.
task automatic tti_reset_preload();
  kd_tcm_path path = get_tcm_path(0);
  int model = kd_m_tcm_new();
  path.source = 6'h01;
  path.sink = 6'h01;
  path.sm_trace = 1;
  wait (tb_otne.u_mon_a.rx_model >= 0);
  kd_m_rx_attach_tcm(tb_otne.u_mon_a.rx_model, model);
  kd_m_tcm_config(model, 1, 0, RX_SINK, DM_PASS, 1, 1, 1, TIM_BOTH);
  wait_resets_released();
  fork
    begin
      tcm_status_wait(1, 32'h1 << tb_otne.u_apb_a.ST_DP_READY,
                      32'h1 << tb_otne.u_apb_a.ST_DP_READY, 1000, "DP_READY");
      source_trace(1, LAYER_SM);
      source_trace(1, 2);
      level_config(1, 1, level_ctrl(1, RX_TRANSPARENT, DM_PASS, 0, 0, 0, TIM_OFF));
      tx_level_sourced[1][2] = 1;
      traces_change(1);
    end
    begin
      tcm_status_wait(0, 32'h1 << tb_otne.u_apb_b.ST_DP_READY,
                      32'h1 << tb_otne.u_apb_b.ST_DP_READY, 1000, "DP_READY");
      layer_tim_config(0, LAYER_SM, 1, TIM_BOTH);
      level_config(0, 1, level_ctrl(0, RX_SINK, DM_PASS, 1, 1, 1, TIM_BOTH));
    end
  join
  expect_trace(0, LAYER_SM, 1, 1);
  expect_trace(0, 2, 1, 1);
  trace_check_on[1] = 1;
  tables_loaded = 1;
endtask

task automatic tti_reset_test();
  logic [31:0] status;
  logic [31:0] rdata;
  int wrong;
  bit err;

  expect_no_tti_ecc(1, "A after its first table loads");
  expect_no_tti_ecc(0, "B after its first table loads");
  tti_reset_far_end();
  tti_reset_source_end();

  // A's management reset alone, last, because its register set comes back at zero and a rewrite
  // would hand that over in pieces. The line carries the same traces throughout.
  wrong = trace_bytes_wrong[1];
  @(posedge tb_otne.pclk);
  tb_otne.a_management_reset <= 1;
  repeat (8) @(posedge tb_otne.pclk);
  tb_otne.a_management_reset <= 0;
  tcm_transfer(1, 1, TTI_ADDR, tti_address(TABLE_TX, LAYER_SM, 3), rdata, err);
  if (err) fail("TTI_ADDR write refused as the first access after A's management reset");
  window_command(1, CMD_TTI_READ);
  tcm_read(1, TTI_RDATA, rdata);
  if (rdata != {23'h0, 1'b1, tx_trace[1][LAYER_SM][3]})
    fail($sformatf(
         "first trace read after A's management reset gave TTI_RDATA %08h, %02x with VALID expected",
         rdata, tx_trace[1][LAYER_SM][3]));
  tcm_read(1, TTI_STATUS, status);
  if (status[TS_TX_VALID+:8] != 8'h05)
    fail($sformatf("A TTI_STATUS %08h after its management reset, SM and TCM1 valid expected",
                   status));
  tcm_frames(8);
  if (trace_bytes_wrong[1] != wrong)
    fail("A's traces changed on the line across its management reset");

  // the common window runs with the traces and TCM1 on, the scoreboards told by the stream's path
  trace_check_on[1] = 0;
  tcm_alarms_clear(1);
  tcm_alarms_clear(0);
endtask

// a TTI_READ as soon as the register map takes it after a reset, then its result
task automatic first_trace_read(input bit is_a, output logic [31:0] rdata, output int refused);
  logic [31:0] unused;
  bit err = 1;
  refused = 0;
  while (err) begin
    tcm_transfer(is_a, 1, tb_otne.u_apb_a.CMD, CMD_TTI_READ, unused, err);
    if (err) refused++;
  end
  tcm_status_wait(is_a, 32'h1 << tb_otne.u_apb_a.ST_CMD_BUSY, 0, 1000, "trace read after a reset");
  tcm_read(is_a, TTI_RDATA, rdata);
endtask

// the reset drops the tag in flight, as a zeroize does
task automatic reset_datapath(input bit is_a);
  if (is_a) tb_otne.u_mon_a.tag_may_drop = 1;
  else tb_otne.u_mon_b.tag_may_drop = 1;
  @(posedge tb_otne.clk);
  if (is_a) tb_otne.a_datapath_reset <= 1;
  else tb_otne.b_datapath_reset <= 1;
  @(posedge tb_otne.clk);
  if (is_a) tb_otne.a_datapath_reset <= 0;
  else tb_otne.b_datapath_reset <= 0;
endtask

// B's own datapath reset, with its TIM actions on: its accepted and expected tables lose their
// valid bits, so no TIM and no ODU-AIS come from what the RAM still holds
task automatic tti_reset_far_end();
  logic [31:0] status;
  logic [31:0] rdata;
  int ais_before;
  int taken;
  int refused;
  longint since;
  longint unsigned restart = start_ba + 64'h1_0000_0000;
  byte unsigned spare[64];
  tb_otne.u_sb_ab.disarm();
  tb_otne.u_sb_ba.disarm();
  tb_otne.u_mon_a.disarm();
  tb_otne.u_mon_b.disarm();

  // a double error left in word 0 of TCM6's transmit table, which is never valid
  make_trace(spare, 7, 0);
  inject_bits(0, INJ_TTI_ECC_DOUBLE);
  tti_write_byte(0, TABLE_TX, 7, 0, spare[0]);
  tti_read_byte(0, TABLE_TX, 7, 0, rdata);
  if (rdata != 32'h200)
    fail($sformatf("double error before B's reset: TTI_RDATA %08h, 00 with UNCORR expected", rdata));
  expect_tti_ecc_moves(0, 0, 0, 0, 1, "B's double error before its reset");

  tcm_write(0, TTI_ADDR, tti_address(TABLE_ACCEPTED, LAYER_SM, 7));
  reset_datapath(0);
  first_trace_read(0, rdata, refused);
  $display("B's first trace read after its datapath reset: TTI_RDATA %08h, %0d refusals first",
           rdata, refused);
  if (rdata != 0)
    fail($sformatf("first accepted-trace read after B's datapath reset: TTI_RDATA %08h, 0 expected",
                   rdata));
  tcm_read(0, TTI_STATUS, status);
  if (status != 0)
    fail($sformatf("B TTI_STATUS %08h after its datapath reset, every bit clear expected", status));

  // keys back, then the expected tables
  tb_otne.u_mon_b.set_key(tx_slot_ba, key_ba, restart);
  tb_otne.u_apb_b.load_key(0, tx_slot_ba, key_ba, restart);
  tb_otne.u_apb_b.load_key(1, tx_slot_ab, key_ab, start_ab - 1);
  tb_otne.u_apb_b.write(tb_otne.u_apb_b.CTRL,
                        ctrl_base | (tx_slot_ba << tb_otne.u_apb_b.CTRL_TX_SLOT));
  // until the clients get frames again, because the security layer sends ODU-AIS while it resyncs
  wait_link_up(400);
  tcm_read(0, TTI_STATUS, status);
  if (status[TS_EXP_VALID+:8] != 0 || status[TS_TIM+:8] != 0)
    fail($sformatf("B TTI_STATUS %08h before its reload", status));
  ais_before = tb_otne.u_sb_ab.ais_frames;
  expect_trace(0, LAYER_SM, 1, 1);
  expect_trace(0, 2, 1, 1);
  since = tb_otne.cycle;

  // accepted again at the end of the third complete multiframe, with no TIM on the way
  for (int n = 0; n < 4 * 64 + 8; n++) begin
    tcm_frames(1);
    tcm_read(0, TTI_STATUS, status);
    if (status[TS_TIM+:8] != 0) begin
      fail($sformatf("B TTI_STATUS %08h while it accepts A's traces after its reset", status));
      break;
    end
    if (status[TS_RX_VALID+:8] == 8'h05) break;
  end
  taken = (tb_otne.cycle - since) / CYCLES_PER_FRAME;
  $display("B accepted A's SM and TCM1 traces again %0d frames after its reload", taken);
  if (status[TS_RX_VALID+:8] != 8'h05 || status[TS_EXP_VALID+:8] != 8'h05)
    fail($sformatf("B TTI_STATUS %08h after its reset and reload", status));
  if (taken < 3 * 64 - 8) fail($sformatf("B accepted after %0d frames", taken));
  if (tb_otne.u_sb_ab.ais_frames != ais_before)
    fail($sformatf("%0d ODU-AIS frames at B's client after its reset and reload",
                   tb_otne.u_sb_ab.ais_frames - ais_before));
  tti_check_layer(0, TABLE_ACCEPTED, LAYER_SM, tx_trace[1][LAYER_SM], "after B's datapath reset");

  // The word with the double error is not checked until written again. Its first write since the
  // reset takes byte 0 back as stored, with its two bits inverted.
  tti_write_byte(0, TABLE_TX, 7, 1, spare[1]);
  tti_read_byte(0, TABLE_TX, 7, 0, rdata);
  if (rdata != {24'h0, spare[0] ^ 8'hC0})
    fail($sformatf("byte 0 of the word rewritten after B's reset: TTI_RDATA %08h, %02x expected",
                   rdata, spare[0] ^ 8'hC0));
  expect_no_tti_ecc(0, "B after its datapath reset and reload");

  // errors injected after the reset count exactly
  inject_bits(0, INJ_TTI_ECC_SINGLE);
  tti_write_byte(0, TABLE_TX, 7, 2, spare[2]);
  tti_read_byte(0, TABLE_TX, 7, 1, rdata);
  if (rdata != {24'h0, spare[1]})
    fail($sformatf("single error after B's reset: TTI_RDATA %08h, %02x expected", rdata, spare[1]));
  expect_tti_ecc_moves(0, 0, 0, 1, 0, "B's single error after its reset");
endtask

// A's datapath reset alone: the transmit tables lose their valid bits, the RAM keeps the bytes
task automatic tti_reset_source_end();
  logic [31:0] status;
  logic [31:0] rdata;
  int ais_before;
  int checked;
  int refused;
  byte unsigned spare[64];
  tb_otne.u_sb_ab.disarm();
  tb_otne.u_sb_ba.disarm();
  tb_otne.u_mon_a.disarm();
  tb_otne.u_mon_b.disarm();
  tcm_write(1, TTI_ADDR, tti_address(TABLE_TX, LAYER_SM, 5));
  tx_trace_valid[1] = '{0, 0, 0, 0, 0, 0, 0, 0};
  traces_change(1);
  reset_datapath(1);
  first_trace_read(1, rdata, refused);
  $display("A's first trace read after its datapath reset: TTI_RDATA %08h, %0d refusals first",
           rdata, refused);
  if (rdata != {24'h0, tx_trace[1][LAYER_SM][5]})
    fail($sformatf(
         "first trace read after A's datapath reset: TTI_RDATA %08h, the byte %02x without VALID expected",
         rdata, tx_trace[1][LAYER_SM][5]));
  tcm_read(1, TTI_STATUS, status);
  if (status[TS_TX_VALID+:8] != 0)
    fail($sformatf("A TTI_STATUS %08h after its datapath reset, reload status expected", status));

  // keys back; until its tables are valid A sends zero trace bytes, held by the line check
  reload_a(start_ab + 64'h1_0000_0000);
  wait_link_up(400);
  checked = trace_bytes_checked[1];
  tcm_frames(4);
  if (trace_bytes_checked[1] == checked)
    fail("no trace byte of A checked while its tables were invalid");
  ais_before = tb_otne.u_sb_ab.ais_frames;
  tti_validate(1, TABLE_TX, LAYER_SM, 1);
  tti_validate(1, TABLE_TX, 2, 1);
  tx_trace_valid[1][LAYER_SM] = 1;
  tx_trace_valid[1][2] = 1;
  traces_change(1);
  tcm_frames(16);
  tcm_read(0, TTI_STATUS, status);
  if (status[TS_TIM+:8] != 0 || status[TS_RX_VALID+:8] != 8'h05)
    fail($sformatf("B TTI_STATUS %08h after A's datapath reset and reload", status));
  if (tb_otne.u_sb_ab.ais_frames != ais_before)
    fail($sformatf("%0d ODU-AIS frames at B's client after A's reload",
                   tb_otne.u_sb_ab.ais_frames - ais_before));
  tti_check_layer(1, TABLE_TX, LAYER_SM, tx_trace[1][LAYER_SM], "A's transmit table after its reset");

  // a table never written before, loaded after the reset from the RAM's power-up contents
  make_trace(spare, 6, 1);
  tti_write_layer(1, TABLE_EXPECTED, 6, spare);
  tti_validate(1, TABLE_EXPECTED, 6, 1);
  tti_check_layer(1, TABLE_EXPECTED, 6, spare, "A's expected TCM5 table loaded after its reset");
  tti_validate(1, TABLE_EXPECTED, 6, 0);
  expect_no_tti_ecc(1, "A after its datapath reset and reload");
endtask

// test-tb-tti-ecc
task automatic tti_ecc_counts(input bit is_a, output int unsigned corr, output int unsigned uncorr);
  logic [31:0] word;
  if (is_a) begin
    tb_otne.u_apb_a.sequence_lock.get(1);
    tb_otne.u_apb_a.command(tb_otne.u_apb_a.CMD_SNAPSHOT);
    tb_otne.u_apb_a.read(CNT_TTI_ECC_CORR, word);
    corr = word;
    tb_otne.u_apb_a.read(CNT_TTI_ECC_UNCORR, word);
    uncorr = word;
    tb_otne.u_apb_a.sequence_lock.put(1);
  end else begin
    tb_otne.u_apb_b.sequence_lock.get(1);
    tb_otne.u_apb_b.command(tb_otne.u_apb_b.CMD_SNAPSHOT);
    tb_otne.u_apb_b.read(CNT_TTI_ECC_CORR, word);
    corr = word;
    tb_otne.u_apb_b.read(CNT_TTI_ECC_UNCORR, word);
    uncorr = word;
    tb_otne.u_apb_b.sequence_lock.put(1);
  end
endtask

task automatic expect_tti_ecc_moves(input bit is_a, input int unsigned corr_base,
                                    input int unsigned uncorr_base, input int corr_moves,
                                    input int uncorr_moves, input string what);
  int unsigned corr;
  int unsigned uncorr;
  logic [31:0] alarm;
  tti_ecc_counts(is_a, corr, uncorr);
  tcm_read(is_a, TTI_ALARM, alarm);
  $display("%s: corrected %0d, uncorrectable %0d, TTI_ALARM %08h", what, corr - corr_base,
           uncorr - uncorr_base, alarm);
  if (corr - corr_base != corr_moves || uncorr - uncorr_base != uncorr_moves)
    fail($sformatf("%s: %0d corrected and %0d uncorrectable reads counted, %0d and %0d expected",
                   what, corr - corr_base, uncorr - uncorr_base, corr_moves, uncorr_moves));
  if (alarm[TA_ECC_SINGLE] != (corr_moves > 0) || alarm[TA_ECC_DOUBLE] != (uncorr_moves > 0))
    fail($sformatf("%s: TTI_ALARM %08h", what, alarm));
  tcm_write(is_a, TTI_ALARM, 32'h300);
endtask

// Nothing counted or flagged since the counters were cleared by the last datapath reset, and the
// ECC bits of TTI_ALARM clear since they were last cleared. The tables hold random contents until
// written, so this fails if a table write or read checks a word not yet written.
task automatic expect_no_tti_ecc(input bit is_a, input string what);
  int unsigned corr;
  int unsigned uncorr;
  logic [31:0] alarm;
  tti_ecc_counts(is_a, corr, uncorr);
  tcm_read(is_a, TTI_ALARM, alarm);
  $display("%s: corrected %0d, uncorrectable %0d, TTI_ALARM %08h", what, corr, uncorr, alarm);
  if (corr != 0 || uncorr != 0 || alarm[TA_ECC_SINGLE] || alarm[TA_ECC_DOUBLE])
    fail($sformatf("%s: %0d corrected and %0d uncorrectable reads counted, TTI_ALARM %08h", what,
                   corr, uncorr, alarm));
endtask

// an error armed for the next window write, stored in word 'word' of a live SM trace, one whole
// multiframe of fetches, then the word rewritten
task automatic live_word_error(input bit double, input int word, input string what);
  int unsigned corr;
  int unsigned uncorr;
  logic [31:0] rdata;
  int far_from = (3 * word + 24) % 64;
  tti_ecc_counts(1, corr, uncorr);
  inject_bits(1, double ? INJ_TTI_ECC_DOUBLE : INJ_TTI_ECC_SINGLE);

  // the write and the repair both land far from the word's frames, so exactly 3 fetches fall between
  wait_line_mfas(1, far_from);
  tti_write_byte(1, TABLE_TX, LAYER_SM, 3 * word + 1, tx_trace[1][LAYER_SM][3*word+1]);
  if (double) for (int i = 0; i < 3; i++) tx_trace_zero[1][LAYER_SM][3*word+i] = 1;
  tti_read_byte(1, TABLE_TX, LAYER_SM, 3 * word + 2, rdata);
  if (rdata != (double ? 32'h300 : {23'h0, 1'b1, tx_trace[1][LAYER_SM][3*word+2]}))
    fail($sformatf("%s: window read of byte %0d gave TTI_RDATA %08h", what, 3 * word + 2, rdata));
  wait_line_mfas(1, (far_from + 63) % 64);
  wait_line_mfas(1, far_from);
  for (int i = 0; i < 3; i++) tx_trace_zero[1][LAYER_SM][3*word+i] = 0;
  for (int i = 0; i < 3; i++)
    tti_write_byte(1, TABLE_TX, LAYER_SM, 3 * word + i, tx_trace[1][LAYER_SM][3*word+i]);

  // three fetches, the window read and the first read-modify-write of the repair
  expect_tti_ecc_moves(1, corr, uncorr, double ? 0 : 5, double ? 5 : 0, what);
endtask

task automatic tti_ecc_preload();
  kd_tcm_path path = get_tcm_path(0);
  path.sm_trace = 1;
  wait_resets_released();
  tcm_status_wait(1, 32'h1 << tb_otne.u_apb_a.ST_DP_READY, 32'h1 << tb_otne.u_apb_a.ST_DP_READY,
                  1000, "DP_READY");
  source_trace(1, LAYER_SM);
  trace_check_on[1] = 1;
  tables_loaded = 1;
endtask

task automatic tti_ecc_test();
  int unsigned corr;
  int unsigned uncorr;
  logic [31:0] rdata;
  byte unsigned spare[64];

  // TCM6's transmit layer is never valid, so only the window reads it
  make_trace(spare, 7, 1);
  for (int i = 0; i < 3; i++) tti_write_byte(1, TABLE_TX, 7, i, spare[i]);
  expect_no_tti_ecc(1, "A after its first table loads");
  expect_no_tti_ecc(0, "B, no table loaded");
  tti_ecc_counts(1, corr, uncorr);
  tcm_write(1, TTI_ALARM, 32'h300);

  // single error in word 0: two reads and the next write's read find it, then it is gone
  inject_bits(1, INJ_TTI_ECC_SINGLE);
  spare[1] ^= 8'h5A;
  tti_write_byte(1, TABLE_TX, 7, 1, spare[1]);
  for (int i = 0; i < 2; i++) begin
    tti_read_byte(1, TABLE_TX, 7, i, rdata);
    if (rdata != {24'h0, spare[i]})
      fail($sformatf("single error: byte %0d read as TTI_RDATA %08h, %02x expected", i, rdata,
                     spare[i]));
  end
  tti_write_byte(1, TABLE_TX, 7, 2, spare[2]);
  tti_read_byte(1, TABLE_TX, 7, 0, rdata);
  expect_tti_ecc_moves(1, corr, uncorr, 3, 0, "single error through the window");

  // double error in word 0: every read uncorrectable until all three bytes are written again
  tti_ecc_counts(1, corr, uncorr);
  inject_bits(1, INJ_TTI_ECC_DOUBLE);
  tti_write_byte(1, TABLE_TX, 7, 0, spare[0]);
  for (int i = 0; i < 3; i++) begin
    tti_read_byte(1, TABLE_TX, 7, i, rdata);
    if (rdata != 32'h200)
      fail($sformatf("double error: byte %0d read as TTI_RDATA %08h, 00 with UNCORR expected", i,
                     rdata));
  end
  for (int i = 0; i < 3; i++) tti_write_byte(1, TABLE_TX, 7, i, spare[i]);
  for (int i = 0; i < 3; i++) begin
    tti_read_byte(1, TABLE_TX, 7, i, rdata);
    if (rdata != {24'h0, spare[i]})
      fail($sformatf("after the repair byte %0d reads TTI_RDATA %08h", i, rdata));
  end
  expect_tti_ecc_moves(1, corr, uncorr, 0, 4, "double error through the window");

  // the live SM trace: a single error is corrected in every fetch, a double sends its word as 00
  live_word_error(0, 4, "single error in a live trace");
  live_word_error(1, 9, "double error in a live trace");
  tcm_frames(4);
  tti_check_layer(1, TABLE_TX, LAYER_SM, tx_trace[1][LAYER_SM], "after the repairs");
  $display("KD-TTI-ECC %0d trace bytes of A checked on the line, %0d wrong", trace_bytes_checked[1],
           trace_bytes_wrong[1]);
  trace_check_on[1] = 0;
  tcm2_quiet();
endtask

// test-tb-tti-mfas-jump: A's client MFAS jumps forward and back with SM and TCM traces sourced
// forward into the second half of the multiframe, back by 40, forward by 57, back by 7
int mfas_jumps[4] = '{25, -40, 57, -7};

task automatic mfas_jump_a(input int step);
  byte unsigned from;
  byte unsigned to;
  kd_frame seen = tb_otne.u_gen_a.current;
  while (tb_otne.u_gen_a.current == seen || tb_otne.u_gen_a.current.b[MFAS_POS] % 8 != 7)
    @(posedge tb_otne.clk);
  from = tb_otne.u_gen_a.current.b[MFAS_POS];
  to = 8'(tb_otne.u_gen_a.source.mfas + step);
  tb_otne.u_gen_a.source.mfas = to;
  $display("A's client MFAS jumps by %0d from %02x to %02x at cycle %0d", step, from, to,
           tb_otne.cycle);
  tcm_frames(24);
endtask

// the tables while the link comes up, the levels sourced once it is up
task automatic tti_mfas_jump_preload();
  kd_tcm_path path = get_tcm_path(0);
  path.sm_trace = 1;
  wait_resets_released();
  tcm_status_wait(1, 32'h1 << tb_otne.u_apb_a.ST_DP_READY, 32'h1 << tb_otne.u_apb_a.ST_DP_READY,
                  1000, "DP_READY");
  source_trace(1, LAYER_SM);
  for (int layer = 2; layer < 8; layer += 2) source_trace(1, layer);
  trace_check_on[1] = 1;
  tables_loaded = 1;
endtask

task automatic tti_mfas_jump_test();
  int checked_before;
  tb_otne.u_sb_ab.disarm();
  tb_otne.u_mon_a.disarm();
  tb_otne.u_mon_b.disarm();
  for (int layer = 2; layer < 8; layer += 2) begin
    level_config(1, layer - 1, level_ctrl(1, RX_TRANSPARENT, DM_PASS, 0, 0, 0, TIM_OFF));
    tx_level_sourced[1][layer] = 1;
    traces_change(1);
  end
  tcm_frames(2);
  checked_before = trace_bytes_checked[1];
  foreach (mfas_jumps[j]) mfas_jump_a(mfas_jumps[j]);
  if (trace_bytes_checked[1] - checked_before < 4 * 20 * 4)
    fail($sformatf("only %0d trace bytes checked across the jumps",
                   trace_bytes_checked[1] - checked_before));
  $display("KD-TTI-MFAS %0d trace bytes of A checked across %0d jumps, %0d wrong",
           trace_bytes_checked[1] - checked_before, $size(mfas_jumps), trace_bytes_wrong[1]);
  trace_check_on[1] = 0;
  tcm2_quiet();
endtask

// recovery with every level sourced at A and sunk at B (+TCM_LEVELS on test-tb-recovery)
// The scoreboards learn the levels through the stream's TCM path, and B's receiver model sinks them
// too, so every check of the recovery run stands as it is.
task automatic tcm2_recovery_levels();
  kd_tcm_path path = get_tcm_path(0);
  int model = kd_m_tcm_new();
  kd_m_rx_attach_tcm(tb_otne.u_mon_a.rx_model, model);
  start_trace_tasks();
  source_trace(1, LAYER_SM);
  for (int level = 1; level <= 6; level++) begin
    source_trace(1, level + 1);
    tx_level_sourced[1][level+1] = 1;
    traces_change(1);
    level_config(1, level, level_ctrl(1, RX_TRANSPARENT, DM_PASS, 0, 0, 0, TIM_OFF));
    level_config(0, level, level_ctrl(0, RX_SINK, DM_PASS, 1, 1, 0, TIM_OFF));
    kd_m_tcm_config(model, level, 0, RX_SINK, DM_PASS, 1, 1, 0, 0);
  end
  path.source = 6'h3F;
  path.sink = 6'h3F;
  path.sm_trace = 1;
  trace_check_on[1] = 1;
  $display("levels 1 to 6 sourced at A and sunk at B from cycle %0d", tb_otne.cycle);
  tcm_frames(8);
endtask

task automatic run_tcm2_test();
  if (!(test inside {"tcm-dm", "tcm-dm-cut"})) wait (tables_loaded);
  case (test)
    "tcm-dm": tcm_dm_test();
    "tcm-dm-cut": tcm_dm_cut_test();
    "tti": tti_test();
    "tti-reset": tti_reset_test();
    "tti-ecc": tti_ecc_test();
    default: tti_mfas_jump_test();
  endcase
  tcm_frames(8);
endtask

// +TCM_TRACE on the clean test: both ends source and sink TCM1 and send SM and TCM1 traces, which
// the far end compares in both fields with its action on. The gate-level run uses it, so the
// tables are loaded while the link comes up and the acceptance is checked after the window.
localparam logic [7:0] TRACE_RUN_LAYERS = 8'h05;

task automatic trace_run_setup();
  for (int stream = 0; stream < 2; stream++) begin
    kd_tcm_path path = get_tcm_path(stream);
    path.source = 6'h01;
    path.sink = 6'h01;
    path.sm_trace = 1;
  end
  for (int is_a = 0; is_a < 2; is_a++) begin
    make_trace(tx_trace[is_a][LAYER_SM], LAYER_SM, is_a);
    make_trace(tx_trace[is_a][2], 2, is_a);
  end
  start_trace_tasks();
  fork
    trace_run_preload();
  join_none
endtask

// The model of end e's receive side runs on the far end's line, with the same levels and tables.
task automatic trace_run_models();
  wait (tb_otne.u_mon_a.rx_model >= 0 && tb_otne.u_mon_b.rx_model >= 0);
  for (int e = 0; e < 2; e++) begin
    bit is_a = e == 0;
    tcm_model[e] = kd_m_tcm_new();
    kd_m_tcm_config(tcm_model[e], 1, KD_TCM_SOURCE, KD_TCM_SINK, KD_DM_PASS, 1, 1, 1, TIM_BOTH);
    kd_m_tcm_layer_config(tcm_model[e], LAYER_SM, 1, TIM_BOTH);
    for (int layer = 0; layer < 8; layer++) begin
      if (!TRACE_RUN_LAYERS[layer]) continue;
      for (int i = 0; i < 32; i++)
        kd_m_tcm_tti_write(tcm_model[e], KD_TTI_EXPECTED, layer, i, tx_trace[!is_a][layer][i]);
      kd_m_tcm_tti_validate(tcm_model[e], KD_TTI_EXPECTED, layer, 1);
    end
  end
  kd_m_rx_attach_tcm(tb_otne.u_mon_b.rx_model, tcm_model[0]);
  kd_m_rx_attach_tcm(tb_otne.u_mon_a.rx_model, tcm_model[1]);
endtask

task automatic trace_run_load_end(input bit is_a);
  tcm_status_wait(is_a, 32'h1 << tb_otne.u_apb_a.ST_DP_READY, 32'h1 << tb_otne.u_apb_a.ST_DP_READY,
                  1000, "DP_READY");
  for (int layer = 0; layer < 8; layer++) begin
    if (!TRACE_RUN_LAYERS[layer]) continue;
    tti_write_layer(is_a, TABLE_TX, layer, tx_trace[is_a][layer]);
    tti_validate(is_a, TABLE_TX, layer, 1);
    tx_trace_valid[is_a][layer] = 1;
    traces_change(is_a);
  end
  level_config(is_a, 1, level_ctrl(1, RX_SINK, DM_PASS, 1, 1, 1, TIM_BOTH));
  tx_level_sourced[is_a][2] = 1;
  traces_change(is_a);
  traces_started_at[is_a] = tb_otne.cycle;
  layer_tim_config(is_a, LAYER_SM, 1, TIM_BOTH);
  expect_trace(is_a, LAYER_SM, 1, 1);
  expect_trace(is_a, 2, 1, 1);
endtask

task automatic trace_run_preload();
  trace_run_models();
  wait_resets_released();
  fork
    trace_run_load_end(1);
    trace_run_load_end(0);
  join
  trace_check_on = '{1, 1};
  tables_loaded = 1;
  $display("TCM1 and trail trace tables of both ends loaded at cycle %0d", tb_otne.cycle);
endtask

task automatic trace_run_wait_loaded();
  wait (tables_loaded);
endtask

// The design counters restart with the window's snapshot, and the model's counts from here.
function automatic void trace_run_count_base();
  for (int e = 0; e < 2; e++)
  for (int which = 0; which < 2; which++)
  for (int k = 0; k < 6; k++) tcm_model_base[e][which][k] = kd_m_tcm_count(tcm_model[e], k + 1, which);
endfunction

// After the window: acceptance, the accepted bytes, no TIM, and the counts of every level since
// the window opened, each against the model of the receiving end
task automatic trace_run_check();
  logic [31:0] no_alarm[2][6];
  foreach (no_alarm[e, k]) no_alarm[e][k] = 0;
  fork
    begin
      int taken;
      wait_accepted(1, TRACE_RUN_LAYERS, 5 * 64, traces_started_at[0], taken);
      $display("A accepted B's traces %0d frames after B's tables were complete", taken);
      if (taken >= 0 && taken < 3 * 64 - 4) fail($sformatf("A accepted after %0d frames", taken));
    end
    begin
      int taken;
      wait_accepted(0, TRACE_RUN_LAYERS, 5 * 64, traces_started_at[1], taken);
      $display("B accepted A's traces %0d frames after A's tables were complete", taken);
      if (taken >= 0 && taken < 3 * 64 - 4) fail($sformatf("B accepted after %0d frames", taken));
    end
  join
  tcm_frames(2);

  fork
    trace_run_check_end(1);
    trace_run_check_end(0);
  join
  tcm_counts(0);
  for (int e = 0; e < 2; e++)
  for (int k = 1; k <= 6; k++) begin
    $display("TCM: %s TCM%0d since the window: BIP %0d (model %0d), BEI %0d (model %0d)",
             TCM_END[e], k, tcm_bip[e][k-1], tcm_model_delta[e][0][k-1], tcm_bei[e][k-1],
             tcm_model_delta[e][1][k-1]);
    if (tcm_model_delta[e][0][k-1] != 0 || tcm_model_delta[e][1][k-1] != 0)
      fail($sformatf("the model counts %0d and %0d at %s TCM%0d on a clean line",
                     tcm_model_delta[e][0][k-1], tcm_model_delta[e][1][k-1], TCM_END[e], k));
    if (tcm_bip[e][k-1] != tcm_model_delta[e][0][k-1] || tcm_bei[e][k-1] != tcm_model_delta[e][1][k-1])
      fail($sformatf("%s CNT_TCM%0d_BIP %0d and CNT_TCM%0d_BEI %0d, the model %0d and %0d",
                     TCM_END[e], k, tcm_bip[e][k-1], k, tcm_bei[e][k-1], tcm_model_delta[e][0][k-1],
                     tcm_model_delta[e][1][k-1]));
    tcm_expect_status(e, k, 0, "after the acceptance");
  end
  tcm_expect_alarms(no_alarm, "after the acceptance");
  if (trace_bytes_checked[1] == 0 || trace_bytes_checked[0] == 0)
    fail("no transmitted trace byte was checked");
  $display("KD-TCM-TRACE %0d and %0d trace bytes checked on the lines of A and B, %0d and %0d wrong",
           trace_bytes_checked[1], trace_bytes_checked[0], trace_bytes_wrong[1],
           trace_bytes_wrong[0]);
endtask

// one receiving end: status of its tables, and the accepted bytes read through the window
task automatic trace_run_check_end(input bit is_a);
  int e = is_a ? 0 : 1;
  logic [31:0] status;
  logic [7:0] model_valid = 0;
  logic [7:0] model_tim = 0;
  tcm_read(is_a, TTI_STATUS, status);
  for (int layer = 0; layer < 8; layer++) begin
    int flags = kd_m_tcm_tti_status(tcm_model[e], layer);
    model_valid[layer] = flags[0];
    model_tim[layer] = flags[1];
  end
  if (model_valid != TRACE_RUN_LAYERS || model_tim != 0)
    fail($sformatf("the model of %s has accepted traces %02x and TIM %02x, %02x and none expected",
                   TCM_END[e], model_valid, model_tim, TRACE_RUN_LAYERS));
  if (status[TS_TX_VALID+:8] != TRACE_RUN_LAYERS || status[TS_EXP_VALID+:8] != TRACE_RUN_LAYERS ||
      status[TS_RX_VALID+:8] != model_valid || status[TS_TIM+:8] != model_tim)
    fail($sformatf("%s TTI_STATUS %08h, the tables give transmit and expected %02x, the model accepted %02x and TIM %02x",
                   TCM_END[e], status, TRACE_RUN_LAYERS, model_valid, model_tim));
  for (int layer = 0; layer < 8; layer++) begin
    byte unsigned accepted[64];
    int differ = 0;
    if (!TRACE_RUN_LAYERS[layer] || !model_valid[layer]) continue;
    foreach (accepted[i]) begin
      accepted[i] = kd_m_tcm_tti_read(tcm_model[e], KD_TTI_ACCEPTED, layer, i);
      differ += accepted[i] != tx_trace[!is_a][layer][i];
    end
    if (differ != 0)
      fail($sformatf("the model of %s accepted a layer %0d trace that differs from the one sent in %0d bytes",
                     TCM_END[e], layer, differ));
    tti_check_layer(is_a, TABLE_ACCEPTED, layer, accepted, "accepted, against the model");
  end
endtask
