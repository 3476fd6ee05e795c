// Tandem connection monitoring testbench
`timescale 1ns / 1ps
module tb_tcm;

  localparam WORDS = 408;
  localparam LEVELS = 6;
  localparam TX_DELAY = 2;
  localparam RX_DELAY = 2;
  localparam [15:0] DM_LIMIT = 16'hFFFF;

  // sideband fields
  localparam SB_SOF = 0;
  localparam SB_WIDX = 1;
  localparam SB_MFAS = 10;
  localparam SB_INF = 26;
  localparam SB_INM = 27;
  localparam SB_LALIGN = 28;
  localparam SB_BREAK = 29;
  localparam SB_BAD = 30;
  localparam GCC_WORD = 306;
  localparam [31:0] GCC_FLAGS = 32'h7E7E_7E7E;

  // codes
  localparam [2:0] STAT_LTC = 3'b000;
  localparam [2:0] STAT_NORMAL = 3'b001;
  localparam [2:0] STAT_IAE = 3'b010;
  localparam [2:0] STAT_LCK = 3'b101;
  localparam [2:0] STAT_OCI = 3'b110;
  localparam [2:0] STAT_AIS = 3'b111;
  localparam [3:0] BIAE = 4'b1011;
  localparam RX_TRANSPARENT = 0;
  localparam RX_MONITOR = 1;
  localparam RX_SINK = 2;
  localparam DM_PASS = 0;
  localparam DM_LOOPBACK = 1;
  localparam DM_ORIGINATE = 2;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  // a real falling edge, so the asynchronous reset also clears a random start state
  initial #0.05 rst_n = 1'b0;
  always #1.176 clk = ~clk;

  // DUT
  reg  [     5:0] cfg_tx_mode = '0;
  reg  [    11:0] cfg_rx_mode = '0;
  reg  [    11:0] cfg_dm_mode = '0;
  reg  [     5:0] cfg_ais_en = '0;
  reg  [     5:0] cfg_bdi_en = '0;
  reg  [     5:0] cfg_tim_act = '0;
  reg             dm_start = 1'b0;
  reg  [     2:0] dm_level = '0;
  reg  [     5:0] inj_tcm_bip = '0;
  reg             tx_in_valid = 1'b0;
  reg  [   319:0] tx_in_data = '0;
  reg  [    69:0] tx_in_sb = '0;
  wire            tx_out_valid;
  wire [   319:0] tx_out_data;
  wire [    69:0] tx_out_sb;
  reg  [     7:0] tx_bip = '0;
  reg             tx_tti_valid = 1'b0;
  reg  [     7:0] tx_tti_mfas = '0;
  reg  [    55:0] tx_tti_bytes = '0;
  reg             rx_in_valid = 1'b0;
  reg  [   319:0] rx_in_data = '0;
  reg  [    69:0] rx_in_sb = '0;
  wire            rx_out_valid;
  wire [   319:0] rx_out_data;
  wire [    69:0] rx_out_sb;
  reg  [     7:0] rx_bip = '0;
  reg             rx_bip_ok = 1'b0;
  wire            rx_tti_valid;
  wire [     7:0] rx_tti_mfas;
  wire [    63:0] rx_tti_bytes;
  reg  [     5:0] tim = '0;
  reg             lof = 1'b0;
  reg             lom = 1'b0;
  reg             lane_align = 1'b1;
  wire            ais_req;
  wire [     5:0] st_ltc;
  wire [     5:0] st_ais;
  wire [     5:0] st_lck;
  wire [     5:0] st_oci;
  wire [     5:0] st_iae;
  wire [     5:0] st_biae;
  wire [     5:0] st_bdi;
  wire [     5:0] st_tsf;
  wire [     5:0] st_dm_running;
  wire [     5:0] st_dm_done;
  wire [     5:0] st_dm_failed;
  wire [6*16-1:0] dm_result;
  wire [     5:0] ev_dm_done;
  wire [     5:0] ev_dm_failed;
  wire [    23:0] ev_bip;
  wire [    23:0] ev_bei;
  reg             gcc_tx_en = 1'b0;
  reg  [    31:0] gcc_tx_word = '0;
  reg             gcc_tx_avail = 1'b0;
  wire            gcc_tx_pop;
  reg             gcc_rx_en = 1'b0;
  wire            gcc_rx_valid;
  wire [    31:0] gcc_rx_word;
  wire            gcc_rx_gap;

  kd_tcm dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_tx_mode  (cfg_tx_mode),
      .cfg_rx_mode  (cfg_rx_mode),
      .cfg_dm_mode  (cfg_dm_mode),
      .cfg_ais_en   (cfg_ais_en),
      .cfg_bdi_en   (cfg_bdi_en),
      .cfg_tim_act  (cfg_tim_act),
      .dm_start     (dm_start),
      .dm_level     (dm_level),
      .inj_tcm_bip  (inj_tcm_bip),
      .tx_in_valid  (tx_in_valid),
      .tx_in_data   (tx_in_data),
      .tx_in_sb     (tx_in_sb),
      .tx_out_valid (tx_out_valid),
      .tx_out_data  (tx_out_data),
      .tx_out_sb    (tx_out_sb),
      .tx_bip       (tx_bip),
      .tx_tti_valid (tx_tti_valid),
      .tx_tti_mfas  (tx_tti_mfas),
      .tx_tti_bytes (tx_tti_bytes),
      .rx_in_valid  (rx_in_valid),
      .rx_in_data   (rx_in_data),
      .rx_in_sb     (rx_in_sb),
      .rx_out_valid (rx_out_valid),
      .rx_out_data  (rx_out_data),
      .rx_out_sb    (rx_out_sb),
      .rx_bip       (rx_bip),
      .rx_bip_ok    (rx_bip_ok),
      .rx_tti_valid (rx_tti_valid),
      .rx_tti_mfas  (rx_tti_mfas),
      .rx_tti_bytes (rx_tti_bytes),
      .tim          (tim),
      .lof          (lof),
      .lom          (lom),
      .lane_align   (lane_align),
      .ais_req      (ais_req),
      .st_ltc       (st_ltc),
      .st_ais       (st_ais),
      .st_lck       (st_lck),
      .st_oci       (st_oci),
      .st_iae       (st_iae),
      .st_biae      (st_biae),
      .st_bdi       (st_bdi),
      .st_tsf       (st_tsf),
      .st_dm_running(st_dm_running),
      .st_dm_done   (st_dm_done),
      .st_dm_failed (st_dm_failed),
      .dm_result    (dm_result),
      .ev_dm_done   (ev_dm_done),
      .ev_dm_failed (ev_dm_failed),
      .ev_bip       (ev_bip),
      .ev_bei       (ev_bei),
      .gcc_tx_en    (gcc_tx_en),
      .gcc_tx_word  (gcc_tx_word),
      .gcc_tx_avail (gcc_tx_avail),
      .gcc_tx_pop   (gcc_tx_pop),
      .gcc_rx_en    (gcc_rx_en),
      .gcc_rx_valid (gcc_rx_valid),
      .gcc_rx_word  (gcc_rx_word),
      .gcc_rx_gap   (gcc_rx_gap)
  );

  int errors = 0;
  int checks = 0;
  longint unsigned cycle = 0;
  int valid_pct = 80;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $error("%s", what);
    end
  endfunction

  // field positions, level k = 1..6
  function automatic int field_word(input int k);
    return (k >= 4) ? 102 : 204;
  endfunction

  function automatic int field_byte(input int k);
    case (k)
      1: return 6;
      2: return 3;
      3: return 0;
      4: return 10;
      5: return 7;
      default: return 4;
    endcase
  endfunction

  // DMtk is bit k of the PM&TCM byte (word 102, byte 2), bit 1 the most significant
  function automatic int dm_data_bit(input int k);
    return 319 - 8 * 2 - (k - 1);
  endfunction

  function automatic logic [7:0] get_byte(input logic [319:0] w, input int b);
    return w[319-8*b-:8];
  endfunction

  function automatic logic [319:0] set_byte(input logic [319:0] w, input int b,
                                            input logic [7:0] v);
    logic [319:0] r = w;
    r[319-8*b-:8] = v;
    return r;
  endfunction

  function automatic int popcount8(input logic [7:0] v);
    int n = 0;
    for (int i = 0; i < 8; i++) n += v[i];
    return n;
  endfunction

  function automatic logic [1:0] rx_mode_of(input logic [11:0] modes, input int k);
    return modes[2*(k-1)+:2];
  endfunction

  function automatic bit rx_active(input logic [1:0] mode);
    return (mode == RX_MONITOR) || (mode == RX_SINK);
  endfunction

  function automatic logic [69:0] make_sb(input int w, input logic [7:0] mfas, input bit in_frame,
                                          input bit in_mframe, input bit lalign, input bit brk);
    logic [69:0] sb = '0;
    sb[SB_SOF] = (w == 0);
    sb[SB_WIDX+:9] = w[8:0];
    sb[SB_MFAS+:8] = mfas;
    sb[SB_INF] = in_frame;
    sb[SB_INM] = in_mframe;
    sb[SB_LALIGN] = lalign;
    sb[SB_BREAK] = brk;
    return sb;
  endfunction

  function automatic logic [319:0] random_word();
    logic [319:0] w;
    for (int i = 0; i < 10; i++) w[32*i+:32] = $urandom;
    return w;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Receive reference: qualification, levels, trail trace hand-off
  // ---------------------------------------------------------------------------------------------

  // qualification state of the frame under way
  int q_stage = 0;  // 0 none, 1 word 0, 2 word 102, 3 word 204
  bit q_ok = 0;
  logic [7:0] q_sm_tti, q_pm_tti, q_mfas, q_dm, q_bip;
  bit q_bip_ok;
  logic [23:0] q_field[1:6];
  int q_wa_snap[1:6];  // each level's count when word 102 of this frame passed
  logic [11:0] rx_mode_now = '0;
  logic [5:0] ais_en_now = '0, bdi_en_now = '0, tim_act_now = '0;

  // level state
  logic [2:0] m_seen[1:6], m_acc[1:6];
  int m_run[1:6];
  bit m_biae[1:6], m_bdi[1:6];
  int m_biae_run[1:6], m_bdi_run[1:6];
  int m_viol_last[1:6];
  int m_near[1:6], m_far[1:6];
  int dut_near[1:6], dut_far[1:6];

  // coverage of the receive cases
  int cov_acc[8];
  int cov_biae = 0, cov_bdi = 0, cov_tsf_tim = 0, cov_ais_req = 0, cov_unqual = 0, cov_qual = 0;
  int cov_near = 0, cov_far = 0, cov_skip_maint = 0;

  // trail trace bytes expected from the DUT
  logic [71:0] exp_tti[$];
  int tti_seen = 0;

  // time of the latest change of anything the status checks read
  longint unsigned last_change = 0;

  task automatic level_reset(input int k);
    m_seen[k] = STAT_NORMAL;
    m_acc[k] = STAT_NORMAL;
    m_run[k] = 0;
    m_biae[k] = 0;
    m_bdi[k] = 0;
    m_biae_run[k] = 0;
    m_bdi_run[k] = 0;
    m_viol_last[k] = 0;
  endtask

  function automatic bit maint(input int k);
    return (m_acc[k] == STAT_LTC) || (m_acc[k] == STAT_AIS) || (m_acc[k] == STAT_LCK) ||
        (m_acc[k] == STAT_OCI);
  endfunction

  function automatic bit model_tsf(input int k);
    return rx_active(rx_mode_of(rx_mode_now, k)) &&
        (maint(k) || (tim[k-1] && tim_act_now[k-1]) || lof || lom || !lane_align);
  endfunction

  function automatic logic [3:0] model_bei_back(input int k);
    if (rx_mode_of(rx_mode_now, k) != RX_SINK) return 4'd0;
    if (m_acc[k] == STAT_IAE) return BIAE;
    return 4'(m_viol_last[k]);
  endfunction

  function automatic bit model_bdi_back(input int k);
    return (rx_mode_of(rx_mode_now, k) == RX_SINK) && bdi_en_now[k-1] && model_tsf(k);
  endfunction

  // one qualified frame applied to level k
  task automatic level_apply(input int k);
    logic [7:0] bip = q_field[k][15:8];
    logic [7:0] third = q_field[k][7:0];
    logic [3:0] bei = third[7:4];
    bit bdi = third[3];
    logic [2:0] stat = third[2:0];
    int v;
    bit m = maint(k);

    // near end
    v = (q_bip_ok && !m) ? popcount8(bip ^ q_bip) : 0;
    if (m) cov_skip_maint++;
    m_near[k] += v;
    m_viol_last[k] = v;
    cov_near += (v > 0);

    // far end
    if (!m && !m_biae[k] && bei <= 4'd8) begin
      m_far[k] += bei;
      cov_far += (bei > 0);
    end

    // STAT
    if (stat == m_seen[k]) m_run[k]++;
    else begin
      m_seen[k] = stat;
      m_run[k]  = 1;
    end
    if (m_run[k] >= 3 && m_acc[k] != stat) begin
      m_acc[k] = stat;
      cov_acc[stat]++;
    end

    // BIAE, three frames each way
    if ((bei == BIAE) == m_biae[k]) m_biae_run[k] = 0;
    else if (++m_biae_run[k] == 3) begin
      m_biae[k] = !m_biae[k];
      m_biae_run[k] = 0;
      cov_biae += m_biae[k];
    end

    // BDI, five frames each way
    if (bdi == m_bdi[k]) m_bdi_run[k] = 0;
    else if (++m_bdi_run[k] == 5) begin
      m_bdi[k] = !m_bdi[k];
      m_bdi_run[k] = 0;
      cov_bdi += m_bdi[k];
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Delay measurement reference
  // ---------------------------------------------------------------------------------------------

  bit d_running[1:6], d_pending[1:6], d_done[1:6], d_failed[1:6], d_value[1:6], d_counting[1:6];
  int d_count[1:6], d_run[1:6], d_first[1:6];
  longint unsigned d_taken_at[1:6];
  int d_result[1:6];
  logic [1:0] d_mode_now[1:6];
  // looped-back bit: the latest qualified one, the one before, and the first cycle of a transmit
  // word 102 at the stage input that carries the latest
  bit d_loop[1:6], d_loop_before[1:6];
  longint unsigned d_loop_from[1:6];
  int d_ev_done = 0, d_ev_failed = 0, dut_ev_done = 0, dut_ev_failed = 0;
  int cov_dm_done = 0, cov_dm_refused = 0;
  int cov_dm_fail[string];
  int dm_results [$];

  task automatic dm_fail(input int k, input string why);
    d_running[k] = 0;
    d_pending[k] = 0;
    d_failed[k]  = 1;
    d_ev_failed++;
    cov_dm_fail[why] = cov_dm_fail.exists(why) ? cov_dm_fail[why] + 1 : 1;
    last_change = cycle;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Transmit reference
  // ---------------------------------------------------------------------------------------------

  logic [5:0] t_src = '0;
  int t_frame = -1;
  bit t_first_word = 1;
  bit t_break_prev = 0;
  int t_iae_left[1:6];
  bit t_inj[1:6];
  logic [55:0] t_tti = '0;
  logic [55:0] tti_sent = '0;
  logic [7:0] tti_sent_mfas = '0;
  bit tti_sent_ok = 0;
  int cov_tx_iae = 0, cov_tx_inj = 0, cov_tti_zero = 0, cov_tx_loop = 0;

  typedef struct {
    longint unsigned at;
    logic [319:0] data;
    logic [69:0] sb;
  } word_t;

  word_t tx_exp[$];
  word_t rx_exp[$];

  // Every input word of both stages, in the order of the clock edge that takes it. Start and
  // line defects are taken before the words of the same edge, and the transmit word before the
  // receive one. Both stages take two cycles, so a transmit word 102 taken at the same edge as a
  // receive word 102 leaves in the same cycle, and its increment is in the count taken.
  always @(posedge clk) begin
    if (rst_n) begin
      // measurement starts
      if (dm_start) begin
        int k;
        k = dm_level;
        if (k >= 1 && k <= 6) begin
          if (!d_running[k] && d_mode_now[k] == DM_ORIGINATE) begin
            d_running[k] = 1;
            d_pending[k] = 1;
            d_taken_at[k] = cycle;
            d_done[k] = 0;
            d_failed[k] = 0;
            d_result[k] = 0;
            d_counting[k] = 0;
            d_run[k] = 0;
            last_change = cycle;
          end else cov_dm_refused++;
        end
      end

      // line defects end a measurement
      for (int k = 1; k <= 6; k++) begin
        if (d_running[k] && (lof || lom || !lane_align))
          dm_fail(k, lof ? "lof" : lom ? "lom" : "lane");
      end

      // error insertion requests
      for (int k = 1; k <= 6; k++) if (inj_tcm_bip[k-1]) t_inj[k] = 1;

      if (tx_in_valid) tx_word();
      if (rx_in_valid) rx_word();
    end
  end

  // key-exchange channel bytes of the receive frame under way, and the items expected out
  typedef struct {
    longint unsigned at;
    bit gap;
    logic [31:0] word;
  } gcc_item_t;
  gcc_item_t gcc_rx_exp[$];
  bit g_seen = 0, g_ok = 0;
  logic [31:0] g_bytes = '0;
  int cov_gcc_gap_unqual = 0, cov_gcc_gap_bad = 0, cov_gcc_items = 0, cov_gcc_bad_other = 0;
  int items_before_gcc = 0;

  task automatic rx_word();
    int w = rx_in_sb[SB_WIDX+:9];
    bit good = rx_in_sb[SB_INF] && rx_in_sb[SB_INM] && rx_in_sb[SB_LALIGN] && !rx_in_sb[SB_BREAK];
    logic [319:0] out = rx_in_data;

    if (w == 0) begin
      bit fas = (rx_in_data[319-:48] == 48'hF6F6F6_282828);
      logic [11:0] mode_prev = rx_mode_now;
      bit gcc_frame_ok = g_seen && g_ok;

      // decision on the frame before
      g_seen = 0;
      if (q_stage != 0) begin
        bit qual = (q_stage == 3) && q_ok && good && fas;
        if (gcc_rx_en) begin
          gcc_rx_exp.push_back('{cycle, !(qual && gcc_frame_ok), g_bytes});
          if (!qual) cov_gcc_gap_unqual++;
          else if (!gcc_frame_ok) cov_gcc_gap_bad++;
        end
        rx_mode_now = cfg_rx_mode;
        if (qual) begin
          cov_qual++;
          exp_tti.push_back({
                            q_mfas,
                            q_sm_tti,
                            q_pm_tti,
                            q_field[1][23:16],
                            q_field[2][23:16],
                            q_field[3][23:16],
                            q_field[4][23:16],
                            q_field[5][23:16],
                            q_field[6][23:16]
                            });
          for (int k = 1; k <= 6; k++) begin
            if (rx_active(rx_mode_of(mode_prev, k)) && rx_active(rx_mode_of(rx_mode_now, k)))
              level_apply(k);
          end
        end else cov_unqual++;
        dm_decision(qual);
        if (qual) begin
          for (int k = 1; k <= 6; k++) begin
            d_loop_before[k] = tx_loop_bit(k);
            d_loop[k] = q_dm[8-k];
            d_loop_from[k] = cycle + RX_DELAY + 2 - TX_DELAY;
          end
        end
      end
      rx_mode_now = cfg_rx_mode;
      ais_en_now  = cfg_ais_en;
      bdi_en_now  = cfg_bdi_en;
      tim_act_now = cfg_tim_act;
      for (int k = 1; k <= 6; k++) if (!rx_active(rx_mode_of(rx_mode_now, k))) level_reset(k);
      last_change = cycle;

      q_stage = 1;
      q_ok = good && fas;
      q_sm_tti = get_byte(rx_in_data, 7);
      q_mfas = rx_in_sb[SB_MFAS+:8];
    end else if (w == 102) begin
      q_ok = q_ok && good && (q_stage == 1);
      if (q_stage != 0) q_stage = 2;
      q_dm = get_byte(rx_in_data, 2);
      for (int k = 4; k <= 6; k++) q_field[k] = rx_in_data[319-8*field_byte(k)-:24];
      for (int k = 1; k <= 6; k++) q_wa_snap[k] = d_count[k];
      status_check();
    end else if (w == 204) begin
      q_ok = q_ok && good && (q_stage == 2);
      if (q_stage != 0) q_stage = 3;
      for (int k = 1; k <= 3; k++) q_field[k] = rx_in_data[319-8*field_byte(k)-:24];
      q_pm_tti = get_byte(rx_in_data, 9);
      q_bip = rx_bip;
      q_bip_ok = rx_bip_ok;
    end else if (w == GCC_WORD) begin
      g_seen  = 1;
      g_ok    = good && (rx_in_sb[SB_BAD+39-:4] == 4'h0);
      g_bytes = rx_in_data[319-:32];
    end

    // sunk fields leave as zeros
    for (int k = 1; k <= 6; k++) begin
      if (w == field_word(k) && rx_mode_of(rx_mode_now, k) == RX_SINK)
        out[319-8*field_byte(k)-:24] = 24'h0;
    end
    rx_exp.push_back('{cycle, out, rx_in_sb});
  endtask

  int cov_loop_edge = 0, cov_loop_edge_before = 0;

  function automatic bit tx_loop_bit(input int k);
    if (cycle == d_loop_from[k]) cov_loop_edge++;
    if (cycle + 1 == d_loop_from[k]) cov_loop_edge_before++;
    return (cycle >= d_loop_from[k]) ? d_loop[k] : d_loop_before[k];
  endfunction

  task automatic dm_decision(input bit qual);
    for (int k = 1; k <= 6; k++) begin
      if (!d_running[k]) continue;
      if (!qual) begin
        dm_fail(k, "unqualified");
        continue;
      end
      if (d_pending[k]) continue;
      if (q_dm[8-k] == d_value[k] && d_loop[k] != d_value[k]) begin
        d_first[k] = d_counting[k] ? q_wa_snap[k] : 0;
        d_run[k]   = 1;
      end else if (q_dm[8-k] == d_value[k] && d_run[k] > 0) begin
        d_run[k]++;
        if (d_run[k] == 3) begin
          d_running[k] = 0;
          d_done[k] = 1;
          d_result[k] = d_first[k];
          d_ev_done++;
          cov_dm_done++;
          dm_results.push_back(d_first[k]);
          last_change = cycle;
        end
      end else d_run[k] = 0;
    end
  endtask

  task automatic tx_word();
    int w = tx_in_sb[SB_WIDX+:9];
    logic [319:0] out = tx_in_data;
    bit iae, brk_start;

    // key-exchange channel: the buffer head, or flags when it is empty
    check(gcc_tx_pop == (w == GCC_WORD && gcc_tx_en), $sformatf(
          "gcc_tx_pop %0d on word %0d", gcc_tx_pop, w));
    if (w == GCC_WORD && gcc_tx_en) begin
      if (gcc_buffer.size() != 0) begin
        out[319-:32] = gcc_buffer[0];
        gcc_popped   = 1;
        cov_gcc_sent++;
      end else begin
        out[319-:32] = GCC_FLAGS;
        cov_gcc_flags++;
      end
    end

    if (w == 0) begin
      t_frame++;
      t_src = cfg_tx_mode;
      for (int k = 1; k <= 6; k++) begin
        d_mode_now[k] = cfg_dm_mode[2*(k-1)+:2];
        if (d_running[k] && d_mode_now[k] != DM_ORIGINATE) dm_fail(k, "mode");
      end
      if (tti_sent_ok && tti_sent_mfas == tx_in_sb[SB_MFAS+:8]) t_tti = tti_sent;
      else begin
        t_tti = '0;
        cov_tti_zero++;
      end
      tti_sent_ok = 0;
      out = set_byte(out, 7, t_tti[55:48]);
    end

    // IAE in the 16 STAT bytes of each level after a break starts, that is after a flagged word
    // whose word before was not flagged, or after the first word since reset
    brk_start = (tx_in_sb[SB_BREAK] && !t_break_prev) || t_first_word;
    t_break_prev = tx_in_sb[SB_BREAK];
    t_first_word = 0;

    for (int k = 1; k <= 6; k++) begin
      if (w != field_word(k)) continue;
      iae = (t_iae_left[k] != 0);
      if (iae) t_iae_left[k]--;
      if (t_src[k-1]) begin
        logic [7:0] bip = tx_bip;
        if (t_inj[k]) begin
          bip = ~bip;
          t_inj[k] = 0;
          cov_tx_inj++;
        end
        out[319-8*field_byte(
            k
        )-:24] = {
          t_tti[47-8*(k-1)-:8],
          bip,
          model_bei_back(k),
          model_bdi_back(k),
          iae ? STAT_IAE : STAT_NORMAL
        };
        cov_tx_iae += iae;
      end
    end

    if (brk_start) for (int k = 1; k <= 6; k++) t_iae_left[k] = 16;

    if (w == 102) begin
      // frame 0 is the first whose word 102 enters after the start was taken, the count goes up
      // with each later one and fails where it would pass the limit
      for (int k = 1; k <= 6; k++) begin
        if (!d_running[k]) continue;
        if (d_pending[k] && cycle > d_taken_at[k]) begin
          d_pending[k] = 0;
          d_value[k] = !d_value[k];
          d_counting[k] = 1;
          d_count[k] = 0;
        end else if (d_counting[k]) begin
          if (d_count[k] == DM_LIMIT) dm_fail(k, "limit");
          else d_count[k]++;
        end
      end

      for (int k = 1; k <= 6; k++) begin
        if (d_mode_now[k] == DM_LOOPBACK) begin
          out[dm_data_bit(k)] = tx_loop_bit(k);
          cov_tx_loop++;
        end else if (d_mode_now[k] == DM_ORIGINATE) out[dm_data_bit(k)] = d_value[k];
      end
    end
    tx_exp.push_back('{cycle, out, tx_in_sb});
  endtask

  // The bench stands in for the clk side of the crossing. The buffer changes only at the falling
  // edge, so the stage takes its head at the rising edge without a race.
  logic [31:0] gcc_buffer[$];
  bit gcc_popped = 0;
  int gcc_fill = 2;
  int cov_gcc_sent = 0, cov_gcc_flags = 0;

  always @(negedge clk) begin
    if (gcc_popped) void'(gcc_buffer.pop_front());
    gcc_popped = 0;
    while (gcc_buffer.size() < gcc_fill) gcc_buffer.push_back($urandom);
    gcc_tx_avail = (gcc_buffer.size() != 0);
    gcc_tx_word  = gcc_tx_avail ? gcc_buffer[0] : $urandom;
  end

  // trail trace bytes handed to the transmit stage
  always @(posedge clk) begin
    if (tx_tti_valid) begin
      tti_sent = tx_tti_bytes;
      tti_sent_mfas = tx_tti_mfas;
      tti_sent_ok = 1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------------------------

  // Every word out is compared with its word in, and the latency with the stage delay. The fields
  // sent back from the receive side are read by the reference when the transmit word goes in, at
  // least 100 cycles after the receive decision that set them.
  int tx_words = 0, rx_words = 0;

  always @(posedge clk) begin
    if (rst_n && tx_out_valid) begin
      word_t e;
      tx_words++;
      if (tx_exp.size() == 0) check(0, "transmit word out with none in");
      else begin
        e = tx_exp.pop_front();
        check(cycle - e.at == TX_DELAY, $sformatf("transmit delay %0d", cycle - e.at));
        check(tx_out_sb == e.sb, $sformatf("transmit sideband, word %0d", e.sb[SB_WIDX+:9]));
        check(tx_out_data == e.data, $sformatf(
              "transmit word %0d frame %0d: %h expected %h",
              e.sb[SB_WIDX+:9],
              t_frame,
              tx_out_data ^ e.data,
              e.data
              ));
      end
    end
    if (rst_n && rx_out_valid) begin
      word_t e;
      rx_words++;
      if (rx_exp.size() == 0) check(0, "receive word out with none in");
      else begin
        e = rx_exp.pop_front();
        check(cycle - e.at == RX_DELAY, $sformatf("receive delay %0d", cycle - e.at));
        check(rx_out_sb == e.sb, "receive sideband");
        check(rx_out_data == e.data, $sformatf(
              "receive word %0d: differs in %h", e.sb[SB_WIDX+:9], rx_out_data ^ e.data));
      end
    end
    if (rst_n && gcc_rx_valid) begin
      cov_gcc_items++;
      if (gcc_rx_exp.size() == 0) check(0, "channel item with no frame decided");
      else begin
        gcc_item_t e;
        e = gcc_rx_exp.pop_front();
        check(cycle - e.at == 2, $sformatf("channel item %0d cycles after word 0", cycle - e.at));
        check(gcc_rx_gap == e.gap && (e.gap || gcc_rx_word == e.word), $sformatf(
              "channel item gap %0d word %h, expected gap %0d word %h",
              gcc_rx_gap,
              gcc_rx_word,
              e.gap,
              e.word
              ));
      end
    end
    if (rst_n && rx_tti_valid) begin
      tti_seen++;
      if (exp_tti.size() == 0) check(0, "trail trace bytes from no qualified frame");
      else begin
        logic [71:0] e;
        e = exp_tti.pop_front();
        check({rx_tti_mfas, rx_tti_bytes} == e, $sformatf(
              "trail trace bytes %h expected %h", {rx_tti_mfas, rx_tti_bytes}, e));
      end
    end
    if (rst_n) begin
      for (int k = 1; k <= 6; k++) begin
        dut_near[k] += ev_bip[4*(k-1)+:4];
        dut_far[k] += ev_bei[4*(k-1)+:4];
        check(ev_bip[4*(k-1)+:4] <= 8 && ev_bei[4*(k-1)+:4] <= 8, "count above 8");
      end
      dut_ev_done += $countones(ev_dm_done);
      dut_ev_failed += $countones(ev_dm_failed);
      cov_ais_req += ais_req;
    end
  end

  // status against the reference, at each receive word 102, when nothing changed just before
  int status_checked = 0, status_skipped = 0;

  task automatic status_check();
    bit exp_ais_req = 0;
    if (cycle - last_change < 8) begin
      status_skipped++;
      return;
    end
    status_checked++;
    for (int k = 1; k <= 6; k++) begin
      bit act = rx_active(rx_mode_of(rx_mode_now, k));
      logic [7:0] exp_st, dut_st;
      exp_st = {
        act && m_acc[k] == STAT_LTC,
        act && m_acc[k] == STAT_AIS,
        act && m_acc[k] == STAT_LCK,
        act && m_acc[k] == STAT_OCI,
        act && m_acc[k] == STAT_IAE,
        m_biae[k],
        m_bdi[k],
        model_tsf(k)
      };
      dut_st = {
        st_ltc[k-1],
        st_ais[k-1],
        st_lck[k-1],
        st_oci[k-1],
        st_iae[k-1],
        st_biae[k-1],
        st_bdi[k-1],
        st_tsf[k-1]
      };
      check(dut_st == exp_st, $sformatf(
            "TCM%0d status LTC AIS LCK OCI IAE BIAE BDI TSF %b, expected %b", k, dut_st, exp_st));
      check(dut_near[k] == m_near[k], $sformatf(
            "TCM%0d near-end count %0d, expected %0d", k, dut_near[k], m_near[k]));
      check(dut_far[k] == m_far[k], $sformatf(
            "TCM%0d far-end count %0d, expected %0d", k, dut_far[k], m_far[k]));
      if (model_tsf(k) && tim[k-1] && tim_act_now[k-1]) cov_tsf_tim++;
      if (rx_mode_of(rx_mode_now, k) == RX_SINK && ais_en_now[k-1] && model_tsf(k)) exp_ais_req = 1;

      // measurement
      check(
          {st_dm_running[k-1], st_dm_done[k-1], st_dm_failed[k-1]} ==
                {d_running[k], d_done[k], d_failed[k]},
          $sformatf(
          "TCM%0d measurement running done failed %b%b%b, expected %b%b%b",
          k,
          st_dm_running[k-1],
          st_dm_done[k-1],
          st_dm_failed[k-1],
          d_running[k],
          d_done[k],
          d_failed[k]
          ));
      check(dm_result[16*(k-1)+:16] == d_result[k], $sformatf(
            "TCM%0d measured %0d frames, expected %0d", k, dm_result[16*(k-1)+:16], d_result[k]));
    end
    check(ais_req == exp_ais_req, $sformatf("squelch request %b, expected %b", ais_req, exp_ais_req
          ));
    check(dut_ev_done == d_ev_done && dut_ev_failed == d_ev_failed, $sformatf(
          "measurement events done %0d failed %0d, expected %0d %0d",
          dut_ev_done,
          dut_ev_failed,
          d_ev_done,
          d_ev_failed
          ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------

  // per receive frame content of each level
  logic [2:0] s_stat[1:6];
  int s_stat_left[1:6];
  logic [3:0] s_bei[1:6];
  int s_bei_left[1:6];
  bit s_bdi[1:6];
  int s_bdi_left[1:6];
  logic [7:0] s_dm = '0;

  // receive faults: frame, word, kind (0 INF, 1 INM, 2 lane-aligned, 3 break, 4 FAS, 5 jump)
  int f_frame[$], f_word[$], f_kind[$];

  task automatic add_fault(input int f, input int w, input int kind);
    f_frame.push_back(f);
    f_word.push_back(w);
    f_kind.push_back(kind);
  endtask

  // transmit breaks: frame, first and last word
  int b_frame[$], b_first[$], b_last[$];

  task automatic clear_faults();
    f_frame.delete();
    f_word.delete();
    f_kind.delete();
    b_frame.delete();
    b_first.delete();
    b_last.delete();
  endtask

  task automatic next_level_content(input int k);
    logic [2:0] stats[6] = '{STAT_LTC, STAT_NORMAL, STAT_IAE, STAT_LCK, STAT_OCI, STAT_AIS};
    if (s_stat_left[k] == 0) begin
      s_stat[k] = ($urandom_range(2) == 0) ? STAT_NORMAL : stats[$urandom_range(5)];
      if ($urandom_range(9) == 0) s_stat[k] = 3'($urandom_range(3, 4));
      s_stat_left[k] = $urandom_range(1, 5);
    end
    s_stat_left[k]--;
    if (s_bei_left[k] == 0) begin
      s_bei[k] = ($urandom_range(3) == 0) ? BIAE : 4'($urandom_range(15));
      s_bei_left[k] = (s_bei[k] == BIAE) ? $urandom_range(1, 5) : $urandom_range(1, 3);
    end
    s_bei_left[k]--;
    if (s_bdi_left[k] == 0) begin
      s_bdi[k] = !s_bdi[k];
      s_bdi_left[k] = $urandom_range(1, 8);
    end
    s_bdi_left[k]--;
  endtask

  // frame state
  int frame_no = 0;
  bit loop_mode = 0;
  bit sparse = 0;
  int tti_mode = 0;  // 0 delivered, 1 wrong MFAS, 2 not delivered

  // hooks of the scenario, called before each word is driven
  int hook_frame[$], hook_word[$];
  string hook_what[$];

  // loopback line: receive input is the transmit output delayed by line_delay cycles, marked in
  // frame and aligned, with faults on words 102 of the listed transmit frames
  int line_delay = 0;
  int line_fault_frame = -1;
  // a far end that sends its own DMti on this level, new every frame or held
  int line_dm_level = 0;
  bit line_dm_value = 0;
  bit line_dm_hold = 0;
  typedef struct {
    bit valid;
    logic [319:0] data;
    logic [69:0] sb;
  } line_t;
  line_t line_q[$];

  always @(negedge clk) begin
    if (loop_mode) begin
      line_t in, out;
      in.valid = tx_out_valid;
      in.data  = tx_out_data;
      in.sb    = tx_out_sb;
      if (tx_out_valid) begin
        in.sb[SB_INF] = 1;
        in.sb[SB_INM] = 1;
        if (line_dm_level != 0 && in.sb[SB_WIDX+:9] == 9'd102) begin
          if (!line_dm_hold) line_dm_value = !line_dm_value;
          in.data[dm_data_bit(line_dm_level)] = line_dm_value;
        end
        in.sb[SB_LALIGN] = !(line_fault_frame >= 0 && in.sb[SB_MFAS+:8] == 8'(line_fault_frame) &&
                             in.sb[SB_WIDX+:9] == 9'd102);
      end
      line_q.push_back(in);
      if (line_q.size() > line_delay) begin
        out = line_q.pop_front();
        rx_in_valid = out.valid;
        rx_in_data  = out.data;
        rx_in_sb    = out.sb;
      end else rx_in_valid = 1'b0;
    end
  end

  task automatic run_hooks(input int w);
    for (int i = 0; i < hook_frame.size(); i++) begin
      if (hook_frame[i] == frame_no && hook_word[i] == w) do_hook(hook_what[i]);
    end
  endtask

  task automatic hook(input int f, input int w, input string what);
    hook_frame.push_back(f);
    hook_word.push_back(w);
    hook_what.push_back(what);
  endtask

  task automatic set_rx(input int k, input int mode, input bit ais, input bit bdi, input bit tact);
    cfg_rx_mode[2*(k-1)+:2] = 2'(mode);
    cfg_ais_en[k-1] = ais;
    cfg_bdi_en[k-1] = bdi;
    cfg_tim_act[k-1] = tact;
  endtask

  task automatic start_dm(input int k);
    dm_start = 1'b1;
    dm_level = 3'(k);
  endtask

  task automatic do_hook(input string what);
    case (what)
      "inj1": inj_tcm_bip[0] = 1'b1;
      "inj3": inj_tcm_bip[2] = 1'b1;
      "inj4": inj_tcm_bip[3] = 1'b1;
      "tti_wrong": tti_mode = 1;
      "tti_none": tti_mode = 2;
      "tti_ok": tti_mode = 0;
      "modes_b": begin
        cfg_tx_mode[2] = 1'b1;
        set_rx(2, RX_SINK, 1, 1, 0);
        set_rx(5, RX_TRANSPARENT, 0, 0, 0);
        cfg_dm_mode[2*(2-1)+:2] = DM_LOOPBACK;
      end
      "modes_c": begin
        set_rx(3, RX_MONITOR, 1, 1, 1);
        set_rx(5, RX_SINK, 1, 1, 0);
        cfg_tx_mode[0] = 1'b0;
      end
      "tim4_on": tim[3] = 1'b1;
      "tim4_off": tim[3] = 1'b0;
      "tim1_on": tim[0] = 1'b1;
      "tim1_off": tim[0] = 1'b0;
      "lof_on": lof = 1'b1;
      "lof_off": lof = 1'b0;
      "lom_on": lom = 1'b1;
      "lom_off": lom = 1'b0;
      "la_off": lane_align = 1'b0;
      "la_on": lane_align = 1'b1;
      "dm_bits_new": s_dm = 8'hFC;
      "dm_bits_old": s_dm = 8'h00;
      "start1": start_dm(1);
      "start2": start_dm(2);
      "start3": start_dm(3);
      "start4": start_dm(4);
      "start5": start_dm(5);
      "start6": start_dm(6);
      "start7": start_dm(7);
      "dm6_pass": cfg_dm_mode[2*(6-1)+:2] = DM_PASS;
      "gcc_on": begin
        gcc_tx_en = 1'b1;
        gcc_rx_en = 1'b1;
      end
      "gcc_off": begin
        gcc_tx_en = 1'b0;
        gcc_rx_en = 1'b0;
      end
      "gcc_starve": gcc_fill = 0;
      "gcc_one": gcc_fill = 1;
      "gcc_full": gcc_fill = 2;
      default: $fatal(1, "unknown hook %s", what);
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------------------------

  // Everything that waits on the clock is a method of this class, because the coverage build
  // copies a module task into every call, and the scenarios run frames from dozens of places.
  class tcm_sequences;
    // one frame on both stages, the receive one from the level content and the faults
    task drive_frame();
      logic [319:0] rx_fr[WORDS];
      logic [7:0] mfas = frame_no[7:0];
      logic [7:0] bipv = $urandom;

      // only the words a measurement counts, and the words next to them, because no stream of the
      // transmit grid ever brings word 102 less than 102 cycles after word 0
      if (sparse) begin
        int sparse_words[5] = '{0, 1, 101, 102, 204};
        foreach (sparse_words[i]) begin
          int w = sparse_words[i];
          run_hooks(w);
          tx_in_valid = 1'b1;
          tx_in_data  = {w[8:0], 311'd0};
          tx_in_sb    = make_sb(w, mfas, 0, 0, 0, 0);
          @(negedge clk);
          tx_in_valid = 1'b0;
          dm_start    = 1'b0;
        end
        frame_no++;
        return;
      end

      // receive frame
      for (int w = 0; w < WORDS; w++) rx_fr[w] = random_word();
      rx_fr[0][319-:48] = 48'hF6F6F6_282828;
      rx_fr[0] = set_byte(rx_fr[0], 6, mfas);
      rx_fr[102] = set_byte(rx_fr[102], 2, s_dm);
      for (int k = 1; k <= 6; k++) begin
        logic [7:0] err = ($urandom_range(2) == 0) ? 8'($urandom) : 8'h00;
        next_level_content(k);
        rx_fr[field_word(k)][319-8*field_byte(k)-:24] = {8'($urandom), bipv ^ err, s_bei[k],
                                                         s_bdi[k], s_stat[k]};
      end

      for (int w = 0; w < WORDS; w++) begin
        logic [319:0] tx_w = random_word();
        bit in_frame = 1, in_mframe = 1, aligned = 1, brk = 0, tx_brk = 0;
        int jump_to = -1;

        run_hooks(w);
        while ($urandom_range(99) >= valid_pct) @(negedge clk);

        // faults of this word
        for (int i = 0; i < f_frame.size(); i++) begin
          if (f_frame[i] != frame_no || f_word[i] != w) continue;
          case (f_kind[i])
            0: in_frame = 0;
            1: in_mframe = 0;
            2: aligned = 0;
            3: brk = 1;
            4: rx_fr[0][319-:8] = 8'h00;
            5: jump_to = w + 100;
            default: ;
          endcase
        end
        for (int i = 0; i < b_frame.size(); i++)
        if (b_frame[i] == frame_no && w >= b_first[i] && w <= b_last[i]) tx_brk = 1;

        // transmit word, with the trail trace bytes of the next frame near the end of this one
        if (w == 0) tx_w[319-:48] = 48'hF6F6F6_282828;
        if (w == 0) tx_w = set_byte(tx_w, 6, mfas);
        if (w == 0) tx_bip = $urandom;
        tx_in_valid = 1'b1;
        tx_in_data = tx_w;
        tx_in_sb = make_sb(w, mfas, 0, 0, 0, tx_brk);
        if (w == 380 && tti_mode != 2) begin
          tx_tti_valid = 1'b1;
          tx_tti_mfas  = (tti_mode == 1) ? mfas + 8'd2 : mfas + 8'd1;
          tx_tti_bytes = {$urandom, 24'($urandom)};
        end

        // receive word
        if (!loop_mode) begin
          if (w == 0) begin
            rx_bip = bipv;
            rx_bip_ok = (frame_no % 17 != 5);
          end
          rx_in_valid = 1'b1;
          rx_in_data  = rx_fr[w];
          rx_in_sb    = make_sb(w, mfas, in_frame, in_mframe, aligned, brk);
          // uncorrectable bytes: kind 6 on one of the channel bytes, kind 7 on the byte after them
          for (int i = 0; i < f_frame.size(); i++) begin
            if (f_frame[i] != frame_no || f_word[i] != w) continue;
            if (f_kind[i] == 6) rx_in_sb[SB_BAD+39-$urandom_range(3)] = 1'b1;
            if (f_kind[i] == 7) begin
              rx_in_sb[SB_BAD+39-4] = 1'b1;
              cov_gcc_bad_other++;
            end
          end
        end
        @(negedge clk);
        tx_in_valid  = 1'b0;
        tx_tti_valid = 1'b0;
        rx_in_valid  = 1'b0;
        dm_start     = 1'b0;
        inj_tcm_bip  = '0;

        // a realignment: the flywheel restarts 100 words on, with the break flag on its first word
        if (jump_to >= 0) begin
          for (int j = jump_to; j < WORDS; j++) begin
            rx_in_valid = 1'b1;
            rx_in_data  = rx_fr[j];
            rx_in_sb    = make_sb(j, mfas, 1, 1, 1, j == jump_to);
            tx_in_valid = 1'b0;
            @(negedge clk);
            rx_in_valid = 1'b0;
          end
          w = jump_to;
          // the transmit side keeps its own grid, so the rest of its frame follows as usual
          for (int j = w; j < WORDS; j++) begin
            tx_in_valid = 1'b1;
            tx_in_data  = random_word();
            tx_in_sb    = make_sb(j, mfas, 0, 0, 0, 0);
            @(negedge clk);
            tx_in_valid = 1'b0;
          end
          break;
        end
      end
      frame_no++;
    endtask

    task run_frames(input int n);
      repeat (n) drive_frame();
    endtask

    // levels checked against received frames: every acceptance, the unqualified frames, the mode
    // changes in mid-frame, TIM and the line defects
    task scenario_levels();
      cfg_tx_mode = 6'b101011;  // TCM1, 2, 4, 6 sourced
      set_rx(1, RX_SINK, 1, 1, 0);
      set_rx(2, RX_MONITOR, 1, 1, 1);
      set_rx(3, RX_TRANSPARENT, 1, 1, 1);
      set_rx(4, RX_SINK, 0, 1, 1);
      set_rx(5, RX_MONITOR, 0, 0, 0);
      set_rx(6, RX_SINK, 1, 0, 0);
      cfg_dm_mode = {
        DM_PASS[1:0], DM_PASS[1:0], DM_PASS[1:0], DM_LOOPBACK[1:0], DM_PASS[1:0], DM_LOOPBACK[1:0]
      };

      // unqualified frames, each kind once
      add_fault(20, 102, 1);
      add_fault(23, 0, 3);
      add_fault(26, 204, 2);
      add_fault(29, 0, 4);
      add_fault(32, 150, 5);
      add_fault(35, 0, 0);
      add_fault(38, 0, 2);
      add_fault(42, 50, 5);  // word 102 missing, 204 present
      add_fault(46, 250, 5);  // a realignment after word 204, the frame still qualifies

      // transmit breaks
      b_frame.push_back(10);
      b_first.push_back(50);
      b_last.push_back(50);
      b_frame.push_back(40);
      b_first.push_back(300);
      b_last.push_back(407);
      b_frame.push_back(41);
      b_first.push_back(0);
      b_last.push_back(120);
      b_frame.push_back(80);  // on the TCM1-3 word itself
      b_first.push_back(204);
      b_last.push_back(204);

      hook(12, 150, "inj4");
      hook(12, 300, "inj1");
      hook(12, 310, "inj3");
      hook(15, 300, "tti_wrong");
      hook(16, 300, "tti_none");
      hook(17, 300, "tti_ok");
      hook(44, 60, "modes_b");
      hook(50, 250, "modes_c");
      hook(52, 300, "tim4_on");
      hook(58, 300, "tim4_off");
      hook(54, 300, "tim1_on");
      hook(56, 300, "tim1_off");
      hook(60, 300, "lof_on");
      hook(61, 300, "lof_off");
      hook(63, 300, "lom_on");
      hook(64, 300, "lom_off");
      hook(66, 300, "la_off");
      hook(67, 300, "la_on");
      hook(70, 300, "dm_bits_new");
      hook(73, 300, "dm_bits_old");
      run_frames(90);
    endtask

    // key-exchange channel bytes: inserted words and flags on transmit, items and gaps on receive
    task scenario_gcc();
      int base = frame_no;
      items_before_gcc = cov_gcc_items;
      clear_faults();
      hook(base + 1, 200, "gcc_on");
      hook(base + 4, 100, "gcc_starve");
      hook(base + 8, 100, "gcc_one");
      hook(base + 9, 100, "gcc_full");
      add_fault(base + 3, GCC_WORD, 6);
      add_fault(base + 5, GCC_WORD, 7);
      add_fault(base + 7, GCC_WORD, 0);
      add_fault(base + 9, 102, 2);
      add_fault(base + 11, 250, 5);  // word 306 skipped, the frame still qualifies
      add_fault(base + 13, GCC_WORD, 6);
      add_fault(base + 14, 0, 4);
      add_fault(base + 15, 0, 0);
      hook(base + 16, 350, "gcc_off");
      run_frames(20);
    endtask

    // measurements through the loopback line, with the results, refusals and failures
    // The receive input takes a transmit output word at the next edge when the line has no delay, so
    // a word 102 reaches the receive input TX_DELAY + delay cycles after it entered the transmit stage. A result counts the frames
    // f >= 1 after frame 0 whose word 102 leaves the transmit stage no later than the received word
    // 102 of frame 0 leaves the receive stage, 408 cycles apart with every cycle valid.
    task measure(input int delay, input int level_mask, input int frames,
                 input bit expect_done = 0);
      int round_trip = TX_DELAY + delay;
      int expected = (round_trip + RX_DELAY - TX_DELAY) / WORDS;
      line_delay = delay;
      line_q.delete();
      run_frames(3);
      for (int k = 1; k <= 6; k++)
        if (level_mask[k-1]) hook(frame_no, 200 + k, $sformatf("start%0d", k));
      run_frames(frames);
      if (expect_done) begin
        for (int k = 1; k <= 6; k++) begin
          if (!level_mask[k-1]) continue;
          check(st_dm_done[k-1] && dm_result[16*(k-1)+:16] == expected, $sformatf(
                "TCM%0d measurement over %0d cycles of line: done %b, %0d frames, expected %0d",
                k,
                delay,
                st_dm_done[k-1],
                dm_result[16*(k-1)+:16],
                expected
                ));
        end
      end
    endtask

    task scenario_dm();
      valid_pct   = 100;
      cfg_rx_mode = '0;
      cfg_tx_mode = '0;
      cfg_dm_mode = {6{DM_ORIGINATE[1:0]}};
      loop_mode   = 1;
      clear_faults();
      run_frames(2);

      // results through 0, 1 and 100 frames and odd cycles of line delay
      measure(0, 6'b111111, 8, 1);
      measure(5, 6'b000001, 8, 1);
      measure(405, 6'b100000, 8, 1);
      measure(406, 6'b100000, 8, 1);
      measure(408 + 37, 6'b010010, 10, 1);
      hook(frame_no + 3 + 20, 220, "start3");  // refused, level 3 still running
      hook(frame_no + 3 + 21, 220, "start7");  // no such level
      measure(408 * 100 + 11, 6'b000100, 112, 1);

      // refused while not originating, then failures
      cfg_dm_mode[2*(4-1)+:2] = DM_PASS;
      run_frames(2);
      measure(60, 6'b001000, 4);
      cfg_dm_mode[2*(4-1)+:2] = DM_ORIGINATE;
      run_frames(2);
      line_fault_frame = (frame_no + 3 + 2) % 256;
      measure(60, 6'b000001, 8);
      line_fault_frame = -1;
      hook(frame_no + 3 + 1, 300, "lof_on");
      hook(frame_no + 3 + 1, 310, "lof_off");
      measure(60, 6'b000010, 4);
      hook(frame_no + 3 + 1, 300, "lom_on");
      hook(frame_no + 3 + 1, 310, "lom_off");
      measure(60, 6'b001000, 4);
      hook(frame_no + 3 + 1, 300, "la_off");
      hook(frame_no + 3 + 1, 310, "la_on");
      measure(60, 6'b010000, 4);
      hook(frame_no + 3 + 1, 300, "dm6_pass");
      measure(60, 6'b100000, 4);

      // loopback of a far end's bits, with the transmit word 102 one and two cycles after the
      // confirming receive word 0 at the stage inputs
      cfg_dm_mode[1:0] = DM_LOOPBACK;
      line_dm_level = 1;
      line_delay = 102 - TX_DELAY - 2;
      line_q.delete();
      run_frames(6);
      line_delay = 102 - TX_DELAY - 1;
      line_q.delete();
      run_frames(6);
      line_dm_level = 0;

      // A far end that already sends the new value gives no candidate. One frame with the old value
      // then makes the next frame with the new one the candidate.
      cfg_dm_mode[1:0] = DM_ORIGINATE;
      line_delay = 60;
      line_q.delete();
      line_dm_level = 2;
      line_dm_hold  = 1;
      line_dm_value = !d_value[2];
      run_frames(3);
      hook(frame_no, 202, "start2");
      run_frames(8);
      check(st_dm_running[1] && d_running[2] && d_run[2] == 0,
            "TCM2 measurement took the held value");
      line_dm_value = !d_value[2];
      run_frames(1);
      line_dm_level = 0;
      run_frames(6);
      check(st_dm_done[1] && d_done[2], "TCM2 measurement not done after the old value");
    endtask

    // time limit: only the words a measurement counts, nothing received
    task scenario_limit();
      loop_mode = 0;
      sparse = 1;
      cfg_dm_mode[2*(6-1)+:2] = DM_ORIGINATE;
      run_frames(2);
      hook(frame_no, 102, "start6");

      // the frame after the start is frame 0, and each later one adds one up to the limit
      run_frames(int'(DM_LIMIT) + 2);
      check(st_dm_running[5] && d_running[6], "TCM6 measurement ended below the limit");
      run_frames(1);
      @(negedge clk);
      check(st_dm_failed[5] && d_failed[6], "TCM6 measurement not failed at the limit");
      run_frames(2);
      sparse = 0;
    endtask
  endclass

  tcm_sequences sequences = new();

  initial begin
    int unsigned seed;
    string part;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("PART=%s", part)) part = "all";
    void'($urandom(seed));
    for (int k = 1; k <= 6; k++) begin
      level_reset(k);
      m_near[k] = 0;
      m_far[k] = 0;
      dut_near[k] = 0;
      dut_far[k] = 0;
      s_stat_left[k] = 0;
      s_bei_left[k] = 0;
      s_bdi_left[k] = 0;
      s_bdi[k] = 0;
      t_inj[k] = 0;
      d_running[k] = 0;
      d_pending[k] = 0;
      d_done[k] = 0;
      d_failed[k] = 0;
      d_value[k] = 0;
      d_counting[k] = 0;
      d_count[k] = 0;
      d_result[k] = 0;
      d_mode_now[k] = DM_PASS;
      d_loop[k] = 0;
      d_loop_before[k] = 0;
      d_loop_from[k] = 0;
      t_iae_left[k] = 0;
    end
    for (int i = 0; i < 8; i++) cov_acc[i] = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    if (part == "all" || part == "levels") sequences.scenario_levels();
    if (part == "all" || part == "dm") sequences.scenario_dm();
    if (part == "all" || part == "limit") sequences.scenario_limit();
    if (part == "all" || part == "gcc") sequences.scenario_gcc();
    repeat (20) @(negedge clk);

    // every output word checked
    check(tx_words > 0 && rx_words > 0, "no words out");
    check(tx_exp.size() == 0 && rx_exp.size() == 0, $sformatf(
          "%0d transmit and %0d receive words never came out", tx_exp.size(), rx_exp.size()));
    check(exp_tti.size() == 0, $sformatf("%0d trail trace hand-offs missing", exp_tti.size()));
    check(gcc_rx_exp.size() == 0, $sformatf("%0d channel items missing", gcc_rx_exp.size()));

    // the scenarios reached what they were written for
    if (part == "all" || part == "levels") begin
      check(
          cov_acc[STAT_LTC] > 0 && cov_acc[STAT_IAE] > 0 && cov_acc[STAT_LCK] > 0 &&
                cov_acc[STAT_OCI] > 0 && cov_acc[STAT_AIS] > 0,
          "a STAT value never accepted");
      check(cov_biae > 0 && cov_bdi > 0, "BIAE or BDI never declared");
      check(cov_unqual >= 10, $sformatf("%0d unqualified frames", cov_unqual));
      check(cov_tsf_tim > 0 && cov_ais_req > 0, "no TSF from TIM or no squelch request");
      check(cov_near > 10 && cov_far > 10 && cov_skip_maint > 0, "too few counts");
      check(cov_tx_iae >= 17 && cov_tx_inj == 3 && cov_tti_zero >= 2 && cov_tx_loop > 0, $sformatf(
            "transmit IAE %0d, insertions %0d, zero trail trace frames %0d",
            cov_tx_iae,
            cov_tx_inj,
            cov_tti_zero
            ));
      check(tti_seen == cov_qual, "trail trace hand-offs");
    end
    if (part == "all" || part == "dm") begin
      check(cov_dm_done >= 10, $sformatf("%0d measurements done", cov_dm_done));
      check(cov_loop_edge > 2 && cov_loop_edge_before > 2, $sformatf(
            "looped-back bit taken %0d times at its first cycle and %0d times just before",
            cov_loop_edge,
            cov_loop_edge_before
            ));
      check(cov_dm_refused == 2, $sformatf("%0d starts refused", cov_dm_refused));
      check(cov_dm_fail.exists("unqualified") && cov_dm_fail.exists("lof") && cov_dm_fail.exists(
            "lom") && cov_dm_fail.exists("lane") && cov_dm_fail.exists("mode"),
            "a measurement failure never seen");
    end
    if (part == "all" || part == "gcc") begin
      check(items_before_gcc == 0, "channel items while the channel was off");
      check(
          cov_gcc_sent >= 10 && cov_gcc_flags >= 2 && cov_gcc_items >= 12, $sformatf(
          "channel words sent %0d, flags %0d, items %0d", cov_gcc_sent, cov_gcc_flags, cov_gcc_items
          ));
      check(cov_gcc_gap_unqual >= 3 && cov_gcc_gap_bad >= 3 && cov_gcc_bad_other == 1, $sformatf(
            "channel gaps unqualified %0d, bad bytes %0d", cov_gcc_gap_unqual, cov_gcc_gap_bad));
    end
    if (part == "all" || part == "limit") begin
      check(cov_dm_fail.exists("limit"), "the time limit never reached");
      check(st_dm_failed[5] && !st_dm_running[5] && !st_dm_done[5], "TCM6 not failed at the limit");
    end
    check(status_checked > 50, $sformatf(
          "status checked %0d times, skipped %0d", status_checked, status_skipped));

    $display("checks %0d errors %0d, qualified %0d unqualified %0d, measurements %0d: %p", checks,
             errors, cov_qual, cov_unqual, cov_dm_done, dm_results);
    $display("accepted LTC %0d IAE %0d LCK %0d OCI %0d AIS %0d, BIAE %0d BDI %0d, TIM TSF %0d",
             cov_acc[STAT_LTC], cov_acc[STAT_IAE], cov_acc[STAT_LCK], cov_acc[STAT_OCI],
             cov_acc[STAT_AIS], cov_biae, cov_bdi, cov_tsf_tim);
    $display("status checked %0d skipped %0d, squelch cycles %0d, failures %p, refused %0d",
             status_checked, status_skipped, cov_ais_req, cov_dm_fail, cov_dm_refused);
    $display("transmit IAE fields %0d insertions %0d zero trail trace frames %0d loopback bits %0d",
             cov_tx_iae, cov_tx_inj, cov_tti_zero, cov_tx_loop);
    $display("channel words sent %0d flags %0d, items %0d, gaps unqualified %0d bad bytes %0d",
             cov_gcc_sent, cov_gcc_flags, cov_gcc_items, cov_gcc_gap_unqual, cov_gcc_gap_bad);
    if (errors == 0) $display("KD-PASS tb_tcm");
    else $display("KD-FAIL tb_tcm: %0d errors", errors);
    $finish;
  end

  initial begin
    #10ms;
    $error("timeout");
    $display("KD-FAIL tb_tcm: timeout");
    $finish;
  end

endmodule
