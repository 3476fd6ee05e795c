  // TCM levels, monitors, transparent levels, defects and consequent actions

  import kd_model_pkg::*;

  `include "kd_tb_tcm_apb.svh"

  // End 0 is A and end 1 is B. End e transmits client stream e, which end 1 - e receives, and the
  // model of end e's receive levels runs on the far end's line in the far line monitor's receiver.
  int tcm_model[2] = '{-1, -1};
  int tcm_tx_mode[2][6];
  int tcm_rx_mode[2][6];
  bit tcm_ais_en[2][6];
  bit tcm_bdi_en[2][6];
  byte unsigned tcm_table[2][6][64];
  bit tcm_table_valid[2][6];
  bit tcm_configured = 0;

  // line check of the sourced fields
  bit tcm_line_check_on = 0;
  bit tcm_line_clean = 0;
  int tcm_line_frames[2] = '{0, 0};
  int tcm_inserted[2][6];
  int tcm_iae_frames[2][6];

  localparam string TCM_END[2] = '{"A", "B"};

  function automatic bit tcm_owns(input string name);
    return name inside {"tcm-levels", "tcm-defects"};
  endfunction

  function automatic void tcm_update_paths();
    for (int s = 0; s < 2; s++) begin
      kd_tcm_path path = get_tcm_path(s);
      for (int k = 0; k < 6; k++) begin
        path.source[k] = tcm_tx_mode[s][k] == KD_TCM_SOURCE;
        path.sink[k]   = tcm_rx_mode[1-s][k] == KD_TCM_SINK;
      end
      path.dm_own = 0;
      path.sm_trace = 0;
    end
  endfunction

  // one level of one end: register, scoreboard paths and model alike
  task automatic tcm_level(input int e, input int k, input int tx_mode, input int rx_mode,
                           input bit ais_en, input bit bdi_en);
    tcm_tx_mode[e][k-1] = tx_mode;
    tcm_rx_mode[e][k-1] = rx_mode;
    tcm_ais_en[e][k-1] = ais_en;
    tcm_bdi_en[e][k-1] = bdi_en;
    tcm_update_paths();
    if (tcm_model[e] >= 0)
      kd_m_tcm_config(tcm_model[e], k, tx_mode, rx_mode, KD_DM_PASS, ais_en, bdi_en, 0, 0);
    if (tcm_configured) tcm_ctrl(e == 0, k, tx_mode, rx_mode, KD_DM_PASS, ais_en, bdi_en, 0, 0);
  endtask

  task automatic tcm_plan(input int e, input int k, input int tx_mode, input int rx_mode,
                          input bit ais_en, input bit bdi_en);
    tcm_tx_mode[e][k-1] = tx_mode;
    tcm_rx_mode[e][k-1] = rx_mode;
    tcm_ais_en[e][k-1] = ais_en;
    tcm_bdi_en[e][k-1] = bdi_en;
  endtask

  // tables and levels of one end, after its datapath is ready
  task automatic tcm_configure_end(input int e);
    bit is_a = e == 0;
    if (is_a)
      tb_otne.u_apb_a.wait_status(1 << tb_otne.u_apb_a.ST_DP_READY,
                                  1 << tb_otne.u_apb_a.ST_DP_READY, 1000, "DP_READY");
    else
      tb_otne.u_apb_b.wait_status(1 << tb_otne.u_apb_b.ST_DP_READY,
                                  1 << tb_otne.u_apb_b.ST_DP_READY, 1000, "DP_READY");
    for (int k = 1; k <= 6; k++)
      tcm_ctrl(is_a, k, tcm_tx_mode[e][k-1], tcm_rx_mode[e][k-1], KD_DM_PASS, tcm_ais_en[e][k-1],
               tcm_bdi_en[e][k-1], 0, 0);
    tcm_wait_config(is_a);
    for (int k = 1; k <= 6; k++) begin
      if (!tcm_table_valid[e][k-1]) continue;
      for (int i = 0; i < 64; i++) tti_write(is_a, KD_TTI_TX, k + 1, i, tcm_table[e][k-1][i]);
      tti_validate(is_a, KD_TTI_TX, k + 1, 1);
    end
    $display("TCM: %s configured at cycle %0d", TCM_END[e], tb_otne.cycle);
  endtask

  task automatic tcm_start();
    #1;
    tb_otne.u_gen_a.source.tcm_fields = 6'h3F;
    tb_otne.u_gen_b.source.tcm_fields = 6'h3F;
    wait (tb_otne.u_mon_a.rx_model >= 0 && tb_otne.u_mon_b.rx_model >= 0);
    tcm_model[0] = kd_m_tcm_new();
    tcm_model[1] = kd_m_tcm_new();
    kd_m_rx_attach_tcm(tb_otne.u_mon_b.rx_model, tcm_model[0]);
    kd_m_rx_attach_tcm(tb_otne.u_mon_a.rx_model, tcm_model[1]);
    for (int e = 0; e < 2; e++)
    for (int k = 1; k <= 6; k++)
    kd_m_tcm_config(tcm_model[e], k, tcm_tx_mode[e][k-1], tcm_rx_mode[e][k-1], KD_DM_PASS,
                    tcm_ais_en[e][k-1], tcm_bdi_en[e][k-1], 0, 0);
    wait (tb_otne.presetn === 1'b1 && tb_otne.rst_n === 1'b1);
    fork
      tcm_configure_end(0);
      tcm_configure_end(1);
    join
    tcm_configured = 1;
  endtask

  // settings ahead of reset: levels, traces, channels and a short window
  task automatic tcm_setup();
    for (int k = 1; k <= 6; k++)
      if (TCM_POS[k-1] != kd_m_tcm_field_pos(k))
        $fatal(1, "TCM%0d at byte %0d in the bench and %0d in the model", k, TCM_POS[k-1],
               kd_m_tcm_field_pos(k));
    frames_wanted = 32;
    smf_wanted = 2;
    tb_otne.u_ch_ab.randomize_lanes(60, 1, 1);
    tb_otne.u_ch_ba.randomize_lanes(60, 1, 1);
    for (int e = 0; e < 2; e++)
    for (int k = 1; k <= 6; k++) tcm_plan(e, k, 0, 0, 0, 0);
    if (test == "tcm-levels") begin
      // TCM1 both ways, TCM2 sunk at B and monitored at A, TCM3 the reverse, TCM4-6 the client's
      tcm_plan(0, 1, KD_TCM_SOURCE, KD_TCM_SINK, 1, 1);
      tcm_plan(1, 1, KD_TCM_SOURCE, KD_TCM_SINK, 1, 1);
      tcm_plan(0, 2, KD_TCM_SOURCE, KD_TCM_MONITOR, 0, 0);
      tcm_plan(1, 2, KD_TCM_SOURCE, KD_TCM_SINK, 1, 1);
      tcm_plan(0, 3, KD_TCM_SOURCE, KD_TCM_SINK, 1, 1);
      tcm_plan(1, 3, KD_TCM_SOURCE, KD_TCM_MONITOR, 0, 0);
      tcm_table_valid[0][0] = 1;
      tcm_table_valid[1][1] = 1;
    end else begin
      // B sinks TCM1 with both actions and TCM2 with none, and monitors TCM3; A monitors all three
      tcm_plan(0, 1, KD_TCM_SOURCE, KD_TCM_MONITOR, 0, 0);
      tcm_plan(1, 1, KD_TCM_SOURCE, KD_TCM_SINK, 1, 1);
      tcm_plan(0, 2, KD_TCM_SOURCE, KD_TCM_MONITOR, 0, 0);
      tcm_plan(1, 2, KD_TCM_SOURCE, KD_TCM_SINK, 0, 0);
      tcm_plan(0, 3, KD_TCM_SOURCE, KD_TCM_MONITOR, 0, 0);
      tcm_plan(1, 3, KD_TCM_SOURCE, KD_TCM_MONITOR, 0, 0);
    end
    for (int e = 0; e < 2; e++)
    for (int k = 0; k < 6; k++)
    for (int i = 0; i < 64; i++) tcm_table[e][k][i] = $urandom();
    tcm_update_paths();
    fork
      tcm_start();
    join_none
  endtask

  // sourced fields of one transmitted frame, against its SM BIP-8 and the transmit table
  function automatic void tcm_check_frame(input int e, input kd_line_oh f);
    byte unsigned mfas = f.mfas;
    byte unsigned sm_bip = f.oh[SM_BIP_POS];
    tcm_line_frames[e]++;
    for (int k = 0; k < 6; k++) begin
      int pos = TCM_POS[k];
      byte unsigned tti;
      byte unsigned bip;
      byte unsigned byte3;
      byte unsigned want_tti;
      if (tcm_tx_mode[e][k] != KD_TCM_SOURCE) continue;
      tti = f.oh[pos];
      bip = f.oh[pos+1];
      byte3 = f.oh[pos+2];
      want_tti = tcm_table_valid[e][k] ? tcm_table[e][k][mfas[5:0]] : 8'h00;
      if (tti != want_tti)
        fail($sformatf(
             "%s line frame serial %0d MFAS %02x TCM%0d TTI %02x, expected %02x",
             TCM_END[e],
             f.serial,
             mfas,
             k + 1,
             tti,
             want_tti
             ));
      if (bip == (sm_bip ^ 8'hFF)) tcm_inserted[e][k]++;
      else if (bip != sm_bip)
        fail($sformatf(
             "%s line serial %0d TCM%0d BIP-8 %02x, SM BIP-8 %02x", TCM_END[e], f.serial, k + 1, bip,
             sm_bip));
      if (byte3[7:4] > 8 && byte3[7:4] != KD_BIAE)
        fail($sformatf("%s line serial %0d TCM%0d BEI %0d", TCM_END[e], f.serial, k + 1, byte3[7:4]));
      if (byte3[2:0] == KD_STAT_IAE) tcm_iae_frames[e][k]++;
      else if (byte3[2:0] != KD_STAT_IN_USE)
        fail($sformatf(
             "%s line serial %0d TCM%0d STAT %0d from a source", TCM_END[e], f.serial, k + 1,
             byte3[2:0]));
      if (tcm_line_clean && byte3 != 8'h01)
        fail($sformatf(
             "%s line serial %0d TCM%0d byte 3 %02x on a clean line", TCM_END[e], f.serial, k + 1,
             byte3));
    end
  endfunction

  // every frame the line monitors decode, ODU-AIS and ODU-LCK frames included
  task automatic tcm_line_check();
    tb_otne.u_mon_a.oh_logging = 1;
    tb_otne.u_mon_b.oh_logging = 1;
    forever begin
      repeat (64) @(posedge tb_otne.clk);
      while (tb_otne.u_mon_a.oh_log.size() > 0) begin
        kd_line_oh record = tb_otne.u_mon_a.oh_log.pop_front();
        if (tcm_line_check_on) tcm_check_frame(0, record);
      end
      while (tb_otne.u_mon_b.oh_log.size() > 0) begin
        kd_line_oh record = tb_otne.u_mon_b.oh_log.pop_front();
        if (tcm_line_check_on) tcm_check_frame(1, record);
      end
    end
  endtask

  // design counters and model counts of both ends, cleared or read together
  int unsigned tcm_bip[2][6];
  int unsigned tcm_bei[2][6];
  longint tcm_model_base[2][2][6];
  longint tcm_model_delta[2][2][6];

  task automatic tcm_counts(input bit clear);
    int unsigned bip_a[6];
    int unsigned bei_a[6];
    int unsigned bip_b[6];
    int unsigned bei_b[6];
    fork
      tcm_snapshot(1, clear, bip_a, bei_a);
      tcm_snapshot(0, clear, bip_b, bei_b);
    join
    for (int k = 0; k < 6; k++) begin
      tcm_bip[0][k] = bip_a[k];
      tcm_bei[0][k] = bei_a[k];
      tcm_bip[1][k] = bip_b[k];
      tcm_bei[1][k] = bei_b[k];
    end
    for (int e = 0; e < 2; e++)
    for (int which = 0; which < 2; which++)
    for (int k = 0; k < 6; k++) begin
      longint now = kd_m_tcm_count(tcm_model[e], k + 1, which);
      if (clear) tcm_model_base[e][which][k] = now;
      tcm_model_delta[e][which][k] = now - tcm_model_base[e][which][k];
    end
  endtask

  // design status of a level against the model's and against the intended bits
  task automatic tcm_expect_status(input int e, input int k, input logic [31:0] intended,
                                   input string when);
    logic [31:0] status;
    int model_status = kd_m_tcm_status(tcm_model[e], k);
    tcm_status(e == 0, k, status);
    if (model_status != intended)
      fail($sformatf(
           "%s: the model gives %s TCM%0d status %03x, the specification %03x",
           when,
           TCM_END[e],
           k,
           model_status,
           intended
           ));
    if (status != model_status)
      fail($sformatf(
           "%s: %s TCM_STATUS%0d reads %03x, the model %03x", when, TCM_END[e], k, status, model_status
           ));
  endtask

  task automatic tcm_clear_alarms();
    for (int e = 0; e < 2; e++) begin
      tcm_write(e == 0, TTI_ALARM, 32'hFFFFFFFF);
      for (int k = 1; k <= 6; k++) tcm_write(e == 0, TCM_ALARM1 + 4 * (k - 1), 32'hFFFFFFFF);
    end
  endtask

  // the sticky bits of every level must cover what was wanted and hold nothing else
  task automatic tcm_expect_alarms(input logic [31:0] wanted[2][6], input string when);
    logic [31:0] alarm;
    logic [31:0] summary;
    for (int e = 0; e < 2; e++) begin
      bit any = 0;
      for (int k = 1; k <= 6; k++) begin
        tcm_read(e == 0, TCM_ALARM1 + 4 * (k - 1), alarm);
        any |= alarm != 0;
        if (alarm != wanted[e][k-1])
          fail($sformatf(
               "%s: %s TCM_ALARM%0d %03x, expected %03x", when, TCM_END[e], k, alarm, wanted[e][k-1]
               ));
      end
      tcm_read(e == 0, TTI_ALARM, alarm);
      if (alarm != 0) fail($sformatf("%s: %s TTI_ALARM %03x", when, TCM_END[e], alarm));
      tcm_read(e == 0, tb_otne.u_apb_a.ALARM, summary);
      if (summary[ALARM_TCM] != (any || alarm != 0))
        fail($sformatf("%s: %s ALARM %08h with the TCM alarms %s", when, TCM_END[e], summary,
                       any ? "set" : "clear"));
    end
  endtask

  task automatic tcm_frames(input int frames);
    repeat (frames * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
  endtask

  // clean line, then per-level insertions at both ends
  task automatic tcm_levels();
    int inserted_before[2][6];
    bit [5:0] masks[2][3] = '{'{6'b001111, 6'b000110, 6'b000100}, '{6'b000111, 6'b000011, 6'b000001}};
    int planned[2][6];
    logic [31:0] no_alarm[2][6];
    foreach (no_alarm[e, k]) no_alarm[e][k] = 0;

    // clean: no count, no defect, no alarm
    tcm_line_clean = 1;
    tcm_clear_alarms();
    tcm_counts(1);
    tcm_frames(SMF_FRAMES);
    tcm_counts(0);
    for (int e = 0; e < 2; e++)
    for (int k = 1; k <= 6; k++) begin
      if (tcm_bip[e][k-1] != 0 || tcm_bei[e][k-1] != 0)
        fail($sformatf(
             "%s TCM%0d counted %0d BIP-8 violations and %0d BEI on a clean line",
             TCM_END[e],
             k,
             tcm_bip[e][k-1],
             tcm_bei[e][k-1]
             ));
      if (tcm_model_delta[e][0][k-1] != 0 || tcm_model_delta[e][1][k-1] != 0)
        fail($sformatf(
             "the model counts %0d and %0d at %s TCM%0d on a clean line",
             tcm_model_delta[e][0][k-1],
             tcm_model_delta[e][1][k-1],
             TCM_END[e],
             k
             ));
      tcm_expect_status(e, k, 0, "clean line");
    end
    tcm_expect_alarms(no_alarm, "clean line");
    $display("TCM: clean SMF at both ends, %0d and %0d line frames checked", tcm_line_frames[0],
             tcm_line_frames[1]);

    // insertions: TCM1-3 get 1, 2, 3 at A and 3, 2, 1 at B, and TCM4 at A is transparent
    inserted_before = tcm_inserted;
    tcm_line_clean = 0;
    tcm_counts(1);
    for (int n = 0; n < 3; n++) begin
      fork
        tcm_inject(1, masks[0][n]);
        tcm_inject(0, masks[1][n]);
      join
      for (int e = 0; e < 2; e++)
      for (int k = 0; k < 6; k++) if (masks[e][n][k] && tcm_tx_mode[e][k] == KD_TCM_SOURCE) planned[e][k]++;
      tcm_frames(3);
    end
    tcm_frames(8);
    tcm_counts(0);
    for (int e = 0; e < 2; e++)
    for (int k = 1; k <= 6; k++) begin
      int far = 1 - e;
      int seen = tcm_inserted[e][k-1] - inserted_before[e][k-1];
      int near_expected = kd_m_tcm_expected_violations(planned[e][k-1]);
      bit far_counts = tcm_rx_mode[far][k-1] != 0;
      bit back_counts = tcm_rx_mode[e][k-1] != 0 && tcm_rx_mode[far][k-1] == KD_TCM_SINK &&
          tcm_tx_mode[far][k-1] == KD_TCM_SOURCE;
      $display(
          "TCM: %s TCM%0d %0d insertions, %0d on the line; %s near-end %0d (model %0d), %s far-end %0d (model %0d)",
          TCM_END[e], k, planned[e][k-1], seen, TCM_END[far], tcm_bip[far][k-1],
          tcm_model_delta[far][0][k-1], TCM_END[e], tcm_bei[e][k-1], tcm_model_delta[e][1][k-1]);
      if (seen != planned[e][k-1])
        fail($sformatf(
             "%s TCM%0d: %0d inverted BIP-8 bytes on the line for %0d insertions",
             TCM_END[e],
             k,
             seen,
             planned[e][k-1]
             ));
      if (tcm_model_delta[far][0][k-1] != (far_counts ? near_expected : 0))
        fail($sformatf(
             "the model counts %0d violations at %s TCM%0d for %0d insertions",
             tcm_model_delta[far][0][k-1],
             TCM_END[far],
             k,
             planned[e][k-1]
             ));
      if (tcm_bip[far][k-1] != tcm_model_delta[far][0][k-1])
        fail($sformatf(
             "%s CNT_TCM%0d_BIP %0d, the model %0d",
             TCM_END[far],
             k,
             tcm_bip[far][k-1],
             tcm_model_delta[far][0][k-1]
             ));
      if (tcm_model_delta[e][1][k-1] != (far_counts && back_counts ? near_expected : 0))
        fail($sformatf(
             "the model counts %0d far-end errors at %s TCM%0d for %0d insertions",
             tcm_model_delta[e][1][k-1],
             TCM_END[e],
             k,
             planned[e][k-1]
             ));
      if (tcm_bei[e][k-1] != tcm_model_delta[e][1][k-1])
        fail($sformatf(
             "%s CNT_TCM%0d_BEI %0d, the model %0d",
             TCM_END[e],
             k,
             tcm_bei[e][k-1],
             tcm_model_delta[e][1][k-1]
             ));
    end
    tcm_line_clean = 1;
    for (int e = 0; e < 2; e++) for (int k = 1; k <= 6; k++) tcm_expect_status(e, k, 0, "after the insertions");
    tcm_expect_alarms(no_alarm, "after the insertions");
  endtask

  // A's client writes STAT over TCM1-3 with A's sources off, or A sources them again (code -1)
  task automatic tcm_provoke(input int code[3]);
    tcm_line_check_on = 0;
    for (int k = 1; k <= 3; k++) begin
      if (code[k-1] < 0) begin
        tb_otne.u_gen_a.source.tcm_stat[k-1] = KD_STAT_IN_USE;
        if (tcm_tx_mode[0][k-1] != KD_TCM_SOURCE)
          tcm_level(0, k, KD_TCM_SOURCE, tcm_rx_mode[0][k-1], 0, 0);
      end else begin
        tb_otne.u_gen_a.source.tcm_stat[k-1] = code[k-1];
        if (tcm_tx_mode[0][k-1] != 0) tcm_level(0, k, 0, tcm_rx_mode[0][k-1], 0, 0);
      end
    end
    tcm_wait_config(1);

    // frames already in flight still carry the old owner's fields
    tcm_frames(2);
    tcm_line_check_on = 1;
  endtask

  function automatic logic [31:0] tcm_defect_bit(input int code);
    case (code)
      KD_STAT_LTC: return 1 << KD_TCM_ST_LTC;
      KD_STAT_AIS: return 1 << KD_TCM_ST_AIS;
      KD_STAT_LCK: return 1 << KD_TCM_ST_LCK;
      KD_STAT_OCI: return 1 << KD_TCM_ST_OCI;
      KD_STAT_IAE: return 1 << KD_TCM_ST_IAE;
      default: return 0;
    endcase
  endfunction

  // B's client gets ODU-AIS over the next frames exactly when asked
  task automatic tcm_expect_client_ais(input bit expected, input string when);
    int ais_before = tb_otne.u_sb_ab.ais_frames;
    int matched_before = tb_otne.u_sb_ab.lossy_matched;
    bit model_ais = kd_m_tcm_ais_request(tcm_model[1]);
    tcm_frames(4);
    if (model_ais != expected)
      fail($sformatf("%s: the model's ODU-AIS request at B is %0d, expected %0d", when, model_ais,
                     expected));
    if (expected && tb_otne.u_sb_ab.ais_frames < ais_before + 3)
      fail($sformatf(
           "%s: B's client got %0d ODU-AIS frames in 4 frames", when,
           tb_otne.u_sb_ab.ais_frames - ais_before));
    if (!expected && (tb_otne.u_sb_ab.ais_frames != ais_before ||
                      tb_otne.u_sb_ab.lossy_matched < matched_before + 3))
      fail($sformatf(
           "%s: B's client got %0d ODU-AIS and %0d exact frames in 4 frames",
           when,
           tb_otne.u_sb_ab.ais_frames - ais_before,
           tb_otne.u_sb_ab.lossy_matched - matched_before
           ));
  endtask

  // one round: each of TCM1-3 provoked with its code or left alone, then all cleared
  task automatic tcm_defect_round(input int code[3]);
    string when = $sformatf("STAT %0d, %0d, %0d on TCM1-3", code[0], code[1], code[2]);
    bit b_tsf[3];
    logic [31:0] alarms[2][6];
    foreach (alarms[e, k]) alarms[e][k] = 0;
    tcm_clear_alarms();
    tcm_provoke(code);
    tcm_frames(7);
    for (int k = 1; k <= 3; k++) begin
      logic [31:0] defect = code[k-1] < 0 ? 0 : tcm_defect_bit(code[k-1]);
      b_tsf[k-1] = code[k-1] >= 0 && code[k-1] != KD_STAT_IAE;
      tcm_expect_status(1, k, defect | (b_tsf[k-1] << KD_TCM_ST_TSF), when);
      alarms[1][k-1] = defect | (b_tsf[k-1] << KD_TCM_ST_TSF);
    end
    alarms[0][0] = b_tsf[0] << KD_TCM_ST_BDI;

    // ODU-AIS from TCM1 alone, BDI back over TCM1 alone
    tcm_expect_client_ais(b_tsf[0], when);
    tcm_expect_status(0, 1, b_tsf[0] << KD_TCM_ST_BDI, when);
    tcm_expect_status(0, 2, 0, when);
    tcm_expect_status(0, 3, 0, when);
    tcm_expect_alarms(alarms, when);

    // B's TSF ends after 3 frames of 001 and A's BDI after 5 frames more, plus both pipelines
    tcm_provoke('{-1, -1, -1});
    tcm_frames(12);
    for (int e = 0; e < 2; e++)
    for (int k = 1; k <= 3; k++) tcm_expect_status(e, k, 0, {when, ", cleared"});
    tcm_expect_client_ais(0, {when, ", cleared"});
  endtask

  // a sink that turns transparent drops its status and actions at once, and starts afresh when it
  // turns back
  task automatic tcm_sink_off();
    logic [31:0] ltc = (1 << KD_TCM_ST_LTC) | (1 << KD_TCM_ST_TSF);
    tcm_provoke('{KD_STAT_LTC, -1, -1});
    tcm_frames(7);
    tcm_expect_status(1, 1, ltc, "LTC on TCM1 before its sink turns transparent");
    tcm_level(1, 1, KD_TCM_SOURCE, 0, 1, 1);
    tcm_wait_config(0);
    tcm_frames(2);
    tcm_expect_status(1, 1, 0, "B's TCM1 sink turned transparent");
    tcm_expect_client_ais(0, "B's TCM1 sink turned transparent");
    tcm_frames(8);
    tcm_expect_status(0, 1, 0, "B's TCM1 sink turned transparent, at A");

    tcm_level(1, 1, KD_TCM_SOURCE, KD_TCM_SINK, 1, 1);
    tcm_wait_config(0);
    tcm_frames(5);
    tcm_expect_status(1, 1, ltc, "B's TCM1 a sink again");
    tcm_expect_client_ais(1, "B's TCM1 a sink again");
    tcm_provoke('{-1, -1, -1});
    tcm_frames(12);
    for (int e = 0; e < 2; e++) tcm_expect_status(e, 1, 0, "LTC on TCM1 cleared");
  endtask

  // a transmit break at A: IAE at B's levels, BIAE back at A's
  task automatic tcm_iae();
    logic [31:0] status;
    bit seen_iae[3] = '{0, 0, 0};
    bit seen_biae[3] = '{0, 0, 0};
    int iae_before[3];
    int jump_to;
    for (int k = 0; k < 3; k++) iae_before[k] = tcm_iae_frames[0][k];

    // B's receiver loses the multiframe for a while and says so in its SM BDI
    tb_otne.u_mon_b.disarm();
    tb_otne.u_sb_ba.disarm();
    while (tb_otne.u_gen_a.current.b[MFAS_POS] % SMF_FRAMES != 5) @(posedge tb_otne.clk);
    jump_to = (tb_otne.u_gen_a.source.mfas + 9) & 8'hFF;
    tb_otne.u_gen_a.source.mfas = jump_to;
    $display("TCM: A's client jumps to MFAS %02x at cycle %0d", jump_to, tb_otne.cycle);

    // STAT 010 lasts 16 frames, so both ends show it within 30 frames
    for (int n = 0; n < 30; n++) begin
      tcm_frames(1);
      for (int k = 1; k <= 3; k++) begin
        tcm_status(0, k, status);
        if (status[KD_TCM_ST_IAE]) begin
          if (!seen_iae[k-1]) $display("TCM: B TCM%0d IAE at frame %0d after the jump (status %03x)", k, n, status);
          seen_iae[k-1] = 1;
        end
        tcm_status(1, k, status);
        if (status[KD_TCM_ST_BIAE]) begin
          if (!seen_biae[k-1]) $display("TCM: A TCM%0d BIAE at frame %0d after the jump (status %03x)", k, n, status);
          seen_biae[k-1] = 1;
        end
      end
    end
    // STAT 010 in 16 frames from the start of the break
    for (int k = 1; k <= 3; k++) begin
      bit sink = tcm_rx_mode[1][k-1] == KD_TCM_SINK;
      if (!seen_iae[k-1]) fail($sformatf("B TCM%0d never showed IAE after A's transmit break", k));
      if (seen_biae[k-1] != sink)
        fail($sformatf("A TCM%0d %s BIAE after A's transmit break, B's level being a %s", k,
                       seen_biae[k-1] ? "showed" : "never showed", sink ? "sink" : "monitor"));
      if (tcm_iae_frames[0][k-1] - iae_before[k-1] != KD_TCM_IAE_FRAMES)
        fail($sformatf(
             "A's line carried STAT 010 on TCM%0d in %0d frames after a break, the specification %0d",
             k, tcm_iae_frames[0][k-1] - iae_before[k-1], KD_TCM_IAE_FRAMES));
    end
    tcm_frames(6);
    for (int e = 0; e < 2; e++)
    for (int k = 1; k <= 3; k++) tcm_expect_status(e, k, 0, "36 frames after the break");
  endtask

  // levels change mode while the line carries traffic, both client streams strict
  task automatic tcm_mode_change();
    int strict_before;
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_mon_a.disarm();
    tcm_line_check_on = 0;
    tcm_level(1, 3, KD_TCM_SOURCE, KD_TCM_SINK, 0, 0);
    tcm_level(0, 4, KD_TCM_SOURCE, 0, 0, 0);
    tcm_level(1, 4, 0, KD_TCM_MONITOR, 0, 0);
    fork
      tcm_wait_config(1);
      tcm_wait_config(0);
    join
    $display("TCM: B's TCM3 monitor to sink, TCM4 from A's client to A's source and monitored at B, cycle %0d",
             tb_otne.cycle);
    tcm_frames(3);
    tcm_line_check_on = 1;
    tcm_counts(1);
    tb_otne.u_sb_ab.arm_strict();
    tb_otne.u_sb_ba.arm_strict();
    tb_otne.u_mon_a.arm_strict();
    tb_otne.u_mon_b.arm_strict();
    strict_before = tb_otne.u_sb_ab.strict_frames;
    tcm_frames(SMF_FRAMES);
    tcm_counts(0);
    if (tb_otne.u_sb_ab.strict_frames < 12)
      fail($sformatf("only %0d exact frames at B's client after the mode change",
                     tb_otne.u_sb_ab.strict_frames));
    for (int k = 3; k <= 4; k++) begin
      if (tcm_bip[1][k-1] != 0 || tcm_bei[1][k-1] != 0)
        fail($sformatf("B TCM%0d counted %0d and %0d after the mode change", k, tcm_bip[1][k-1],
                       tcm_bei[1][k-1]));
      tcm_expect_status(1, k, 0, "after the mode change");
    end
  endtask

  task automatic tcm_defects();
    // the A to B stream is lossy while defects come and go, and its line fields change owner
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_mon_a.disarm();
    tcm_defect_round('{-1, KD_STAT_LTC, KD_STAT_LTC});
    tcm_defect_round('{KD_STAT_LTC, -1, -1});
    tcm_defect_round('{KD_STAT_AIS, KD_STAT_LCK, KD_STAT_OCI});
    tcm_defect_round('{KD_STAT_LCK, KD_STAT_OCI, KD_STAT_AIS});
    tcm_defect_round('{KD_STAT_OCI, KD_STAT_AIS, KD_STAT_LCK});
    tcm_sink_off();
    tcm_iae();
    wait_link_up(200);
    tcm_mode_change();
  endtask

  task automatic run_tcm_test();
    wait (tcm_configured);
    tcm_frames(4);
    tcm_line_check_on = 1;
    fork
      tcm_line_check();
    join_none
    open_window();
    case (test)
      "tcm-levels": tcm_levels();
      "tcm-defects": tcm_defects();
      default: fail($sformatf("no TCM test named %s", test));
    endcase
    tcm_clear_alarms();
    $display("TCM: %0d frames of A's line and %0d of B's checked field by field", tcm_line_frames[0],
             tcm_line_frames[1]);
    if (tcm_line_frames[0] == 0 || tcm_line_frames[1] == 0) fail("no line frame was checked");
  endtask
