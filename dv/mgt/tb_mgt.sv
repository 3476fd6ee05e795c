// Management testbench, with its own register model
`timescale 1ns / 1ps
module tb_mgt;

  localparam COUNTERS = 26;
  localparam PRBS_LANES = 20;
  localparam ALL_COUNTERS = COUNTERS + PRBS_LANES;

  // offsets and fields, typed in from the register map
  localparam [11:0] R_ID = 12'h000;
  localparam [11:0] R_VERSION = 12'h004;
  localparam [11:0] R_CTRL = 12'h010;
  localparam [11:0] R_LOF_THR = 12'h014;
  localparam [11:0] R_LOM_THR = 12'h018;
  localparam [11:0] R_MISMATCH = 12'h01C;
  localparam [11:0] R_TX_AID = 12'h020;
  localparam [11:0] R_RX_AID = 12'h024;
  localparam [11:0] R_CMD = 12'h030;
  localparam [11:0] R_INJECT = 12'h034;
  localparam [11:0] R_KEY0 = 12'h040;
  localparam [11:0] R_LOAD_CTR_LO = 12'h060;
  localparam [11:0] R_LOAD_CTR_HI = 12'h064;
  localparam [11:0] R_STATUS = 12'h070;
  localparam [11:0] R_LANE_LOCK = 12'h074;
  localparam [11:0] R_ALARM = 12'h080;
  localparam [11:0] R_IRQ_EN = 12'h084;
  localparam [11:0] R_CNT0 = 12'h100;
  localparam [11:0] R_PRBS0 = 12'h180;
  localparam [11:0] R_VAL0 = 12'h1E0;

  localparam [31:0] CMD_SNAPSHOT = 32'h1;
  localparam [31:0] CMD_SNAPSHOT_CLEAR = 32'h2;
  localparam [31:0] CMD_KEY_LOAD = 32'h4;
  localparam [31:0] CMD_ZEROIZE = 32'h8;
  localparam [31:0] CMD_DIR_RX = 32'h100;
  localparam [31:0] CMD_SLOT1 = 32'h200;

  localparam ST_CMD_BUSY = 20;
  localparam ST_CFG_BUSY = 21;
  localparam ST_DP_READY = 22;
  localparam ST_TX_SLOT_DRAIN = 23;

  localparam AL_LOF = 2;
  localparam AL_SKEW_ERR = 10;
  localparam AL_FAS_ERR = 12;
  localparam AL_VERD_LOST = 18;

  // clocks with unrelated phase
  reg clk = 1'b0;
  reg pclk = 1'b0;
  always #1.1765 clk = ~clk;
  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    #(0.1 + 0.37 * (seed % 27));
    forever #5 pclk = ~pclk;
  end

  // resets released inside the block as the top does it
  reg rst_n_ext = 1'b1;
  reg presetn_ext = 1'b1;

  // real falling edges, so the asynchronous resets also clear a random start state
  initial begin
    #0.05;
    rst_n_ext   = 1'b0;
    presetn_ext = 1'b0;
  end
  wire rst_n;
  wire presetn;

  kd_rst_sync u_rst_dp (
      .clk        (clk),
      .rst_n_async(rst_n_ext),
      .rst_n_sync (rst_n)
  );

  kd_rst_sync u_rst_mg (
      .clk        (pclk),
      .rst_n_async(presetn_ext),
      .rst_n_sync (presetn)
  );

  // APB
  reg          psel = 1'b0;
  reg          penable = 1'b0;
  reg          pwrite = 1'b0;
  reg  [ 11:0] paddr = '0;
  reg  [ 31:0] pwdata = '0;
  reg  [  3:0] pstrb = 4'hF;
  reg  [  2:0] pprot = 3'b000;
  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;

  // datapath side
  wire         cfg_secure;
  wire         cfg_ais_on_fail;
  wire         cfg_fec_corr_en;
  wire         cfg_prbs_gen_en;
  wire         cfg_prbs_chk_en;
  wire         cfg_lpbk_ne;
  wire         cfg_lpbk_fe;
  wire         cfg_tx_slot;
  wire [ 31:0] cfg_tx_aid;
  wire [ 31:0] cfg_rx_aid;
  wire [ 15:0] cfg_lof_set;
  wire [ 15:0] cfg_lof_clr;
  wire [ 15:0] cfg_lom_set;
  wire [ 15:0] cfg_lom_clr;
  wire [  3:0] cfg_mismatch_limit;
  wire         key_ld_tx;
  wire         key_ld_rx;
  wire         key_ld_slot;
  wire [255:0] key_ld_key;
  wire [ 63:0] key_ld_ctr;
  wire         zeroize;
  wire [ 10:0] inj;
  wire         dp_hold;

  reg  [ 19:0] st_lane_lock = '0;
  reg  [ 19:0] st_bits = 20'h1;
  reg  [  1:0] st_in_use = 2'b00;
  reg  [ 63:0] val                [           4];
  reg  [  7:0] inc                [ALL_COUNTERS];
  reg  [ 17:0] ev_alarm = '0;

  // alarm event k also drives the counter of the same event
  wire [  7:0] inc_eff            [ALL_COUNTERS];
  genvar gi;
  generate
    for (gi = 0; gi < ALL_COUNTERS; gi++) begin : g_inc
      assign inc_eff[gi] = inc[gi] | ((gi == 16 && ev_alarm[0]) || (gi == 17 && ev_alarm[1]) ||
                                      (gi == 15 && ev_alarm[2]) || (gi == 13 && ev_alarm[3]) ||
                                      (gi == 14 && ev_alarm[4]) || (gi == 7 && ev_alarm[5]) ||
                                      (gi == 8 && ev_alarm[6]) || (gi == 9 && ev_alarm[7]) ||
                                      (gi == 10 && ev_alarm[8]) || (gi == 12 && ev_alarm[9]) ||
                                      (gi == 18 && ev_alarm[10]) || (gi == 19 && ev_alarm[11]) ||
                                      (gi == 20 && ev_alarm[12]) || (gi == 21 && ev_alarm[13]) ||
                                      (gi == 22 && ev_alarm[14]) || (gi == 23 && ev_alarm[15]) ||
                                      (gi == 24 && ev_alarm[16]) || (gi == 25 && ev_alarm[17]));
    end
  endgenerate

  wire [99:0] prbs_flat;
  generate
    for (gi = 0; gi < PRBS_LANES; gi++) begin : g_prbs
      assign prbs_flat[5*gi+:5] = inc_eff[COUNTERS+gi][4:0];
    end
  endgenerate

  kd_mgt dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .pclk               (pclk),
      .presetn            (presetn),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .cfg_secure         (cfg_secure),
      .cfg_ais_on_fail    (cfg_ais_on_fail),
      .cfg_fec_corr_en    (cfg_fec_corr_en),
      .cfg_prbs_gen_en    (cfg_prbs_gen_en),
      .cfg_prbs_chk_en    (cfg_prbs_chk_en),
      .cfg_lpbk_ne        (cfg_lpbk_ne),
      .cfg_lpbk_fe        (cfg_lpbk_fe),
      .cfg_tx_slot        (cfg_tx_slot),
      .cfg_tx_aid         (cfg_tx_aid),
      .cfg_rx_aid         (cfg_rx_aid),
      .cfg_lof_set        (cfg_lof_set),
      .cfg_lof_clr        (cfg_lof_clr),
      .cfg_lom_set        (cfg_lom_set),
      .cfg_lom_clr        (cfg_lom_clr),
      .cfg_mismatch_limit (cfg_mismatch_limit),
      .dp_hold            (dp_hold),
      .key_ld_tx          (key_ld_tx),
      .key_ld_rx          (key_ld_rx),
      .key_ld_slot        (key_ld_slot),
      .key_ld_key         (key_ld_key),
      .key_ld_ctr         (key_ld_ctr),
      .zeroize            (zeroize),
      .inj_sm_bip         (inj[0]),
      .inj_fec_sym        (inj[1]),
      .inj_tag            (inj[2]),
      .inj_lrx_ecc_single (inj[3]),
      .inj_lrx_ecc_double (inj[4]),
      .inj_fdec_ecc_single(inj[5]),
      .inj_fdec_ecc_double(inj[6]),
      .inj_stx_ecc_single (inj[7]),
      .inj_stx_ecc_double (inj[8]),
      .inj_srx_ecc_single (inj[9]),
      .inj_srx_ecc_double (inj[10]),
      .st_lane_lock       (st_lane_lock),
      .st_lane_align      (st_bits[0]),
      .st_oof             (st_bits[1]),
      .st_lof             (st_bits[2]),
      .st_oom             (st_bits[3]),
      .st_lom             (st_bits[4]),
      .st_ais             (st_bits[5]),
      .st_lck             (st_bits[6]),
      .st_oci             (st_bits[7]),
      .st_sm_bdi          (st_bits[8]),
      .st_pm_bdi          (st_bits[9]),
      .st_tx_slot_active  (st_bits[10]),
      .st_rx_slot_active  (st_bits[11]),
      .st_tx_slot_ready   (st_bits[13:12]),
      .st_rx_slot_ready   (st_bits[15:14]),
      .st_rx_state        (st_bits[17:16]),
      .st_tx_key_busy     (st_bits[18]),
      .st_rx_key_busy     (st_bits[19]),
      .st_tx_slot_in_use  (st_in_use),
      .val_tx_ctr0        (val[0]),
      .val_tx_ctr1        (val[1]),
      .val_rx_floor0      (val[2]),
      .val_rx_floor1      (val[3]),
      .ev_fec_corr        (inc_eff[0]),
      .ev_fec_uncorr      (inc_eff[1][3:0]),
      .ev_sm_bip          (inc_eff[2][3:0]),
      .ev_sm_bei          (inc_eff[3][3:0]),
      .ev_pm_bip          (inc_eff[4][3:0]),
      .ev_pm_bei          (inc_eff[5][3:0]),
      .ev_verd_pass       (inc_eff[6][0]),
      .ev_verd_mismatch   (inc_eff[7][0]),
      .ev_verd_replay     (inc_eff[8][0]),
      .ev_verd_nokey      (inc_eff[9][0]),
      .ev_verd_lost       (inc_eff[10][0]),
      .ev_tx_smf          (inc_eff[11][0]),
      .ev_tx_break        (inc_eff[12][0]),
      .ev_sof_err         (inc_eff[13][0]),
      .ev_mfas_err        (inc_eff[14][0]),
      .ev_fas_err         (inc_eff[15][0]),
      .ev_skew_err        (inc_eff[16][0]),
      .ev_lane_slip       (inc_eff[17][0]),
      .ev_lrx_ecc_corr    (inc_eff[18][0]),
      .ev_lrx_ecc_uncorr  (inc_eff[19][0]),
      .ev_fdec_ecc_corr   (inc_eff[20][0]),
      .ev_fdec_ecc_uncorr (inc_eff[21][0]),
      .ev_stx_ecc_corr    (inc_eff[22][0]),
      .ev_stx_ecc_uncorr  (inc_eff[23][0]),
      .ev_srx_ecc_corr    (inc_eff[24][0]),
      .ev_srx_ecc_uncorr  (inc_eff[25][0]),
      .ev_prbs_err        (prbs_flat)
  );

  int errors = 0;
  int checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $error("%s", what);
    end
  endfunction

  // the datapath is held through every datapath reset
  always @(negedge clk) if (!rst_n) check(dp_hold === 1'b1, "datapath not held in its reset");

  // register model
  logic [31:0] m_ctrl, m_lof, m_lom, m_mismatch, m_tx_aid, m_rx_aid, m_irq_en, m_alarm;
  logic [ 63:0] m_load_ctr;
  logic [255:0] m_key;
  logic [  7:0] m_key_staged;

  // datapath copy of the configuration, as the last completed handoff left it
  logic [31:0] d_ctrl, d_lof, d_lom, d_mismatch, d_tx_aid, d_rx_aid;

  task automatic model_mg_reset();
    m_ctrl = 32'h4;
    m_lof = 32'h0A080A08;
    m_lom = 32'h0A080A08;
    m_mismatch = 32'h3;
    m_tx_aid = 0;
    m_rx_aid = 0;
    m_irq_en = 0;
    m_alarm = 0;
    m_load_ctr = 0;
    m_key = 0;
    m_key_staged = 0;
  endtask

  task automatic model_dp_reset();
    d_ctrl = 32'h4;
    d_lof = 32'h0A080A08;
    d_lom = 32'h0A080A08;
    d_mismatch = 32'h3;
    d_tx_aid = 0;
    d_rx_aid = 0;
  endtask

  task automatic model_handoff();
    d_ctrl = m_ctrl;
    d_lof = m_lof;
    d_lom = m_lom;
    d_mismatch = m_mismatch;
    d_tx_aid = m_tx_aid;
    d_rx_aid = m_rx_aid;
  endtask

  task automatic check_cfg(input string when);
    check(
        {cfg_tx_slot, 1'b0, cfg_lpbk_fe, cfg_lpbk_ne, cfg_prbs_chk_en, cfg_prbs_gen_en,
           cfg_fec_corr_en, cfg_ais_on_fail, cfg_secure} == d_ctrl[8:0],
        $sformatf(
        "%s: datapath CTRL fields %b, expected %b",
        when,
        {
          cfg_tx_slot,
          1'b0,
          cfg_lpbk_fe,
          cfg_lpbk_ne,
          cfg_prbs_chk_en,
          cfg_prbs_gen_en,
          cfg_fec_corr_en,
          cfg_ais_on_fail,
          cfg_secure
        },
        d_ctrl[8:0]
        ));
    check({cfg_lof_clr, cfg_lof_set} == d_lof && {cfg_lom_clr, cfg_lom_set} == d_lom, $sformatf(
          "%s: datapath LOF/LOM thresholds", when));
    check(cfg_mismatch_limit == d_mismatch[3:0], $sformatf("%s: datapath mismatch limit", when));
    check(cfg_tx_aid == d_tx_aid && cfg_rx_aid == d_rx_aid, $sformatf("%s: datapath AIDs", when));
  endtask

  // APB master
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    #0.1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = strb;
    @(posedge pclk);
    #0.1;
    penable = 1'b1;
    @(posedge pclk);
    check(pready === 1'b1, "pready low");
    rdata = prdata;
    err   = pslverr;
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit exp_err = 0);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    check(err == exp_err, $sformatf(
          "write %03x = %08x: pslverr %0d, expected %0d", addr, data, err, exp_err));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, output bit err);
    apb(1'b0, addr, 32'h0, 4'hF, data, err);
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] exp, input bit exp_err = 0);
    logic [31:0] data;
    bit err;
    rd(addr, data, err);
    check(err == exp_err && data == (exp_err ? 32'h0 : exp), $sformatf(
          "read %03x = %08x err %0d, expected %08x err %0d", addr, data, err, exp, exp_err));
  endtask

  function automatic logic [9:0] defects_of(input logic [19:0] st);
    return {st[9:1], !st[0]};
  endfunction

  function automatic logic [31:0] status_expected(input bit cmd_busy, input bit cfg_busy,
                                                  input bit dp_ready);
    return {
      m_key_staged, dp_ready && st_in_use[!st_bits[10]], dp_ready, cfg_busy, cmd_busy, dp_ready ? st_bits : 20'h0
    };
  endfunction

  task automatic wait_idle(input string what);
    logic [31:0] s;
    bit err;
    int n = 0;
    do begin
      rd(R_STATUS, s, err);
      n++;
    end while ((s[ST_CMD_BUSY] || s[ST_CFG_BUSY] || !s[ST_DP_READY]) && n < 200);
    check(n < 200, $sformatf("%s: block never idle", what));
  endtask

  // model-following writes of the RW registers
  task automatic wr_cfg(input logic [11:0] addr, input logic [31:0] data);
    wr(addr, data);
    case (addr)
      R_CTRL: m_ctrl = data & 32'h17F;
      R_LOF_THR: m_lof = data;
      R_LOM_THR: m_lom = data;
      R_MISMATCH: m_mismatch = data & 32'hF;
      R_TX_AID: m_tx_aid = data;
      R_RX_AID: m_rx_aid = data;
      R_IRQ_EN: m_irq_en = data & 32'hFFF_FFFF;
      R_LOAD_CTR_LO: m_load_ctr[31:0] = data;
      R_LOAD_CTR_HI: m_load_ctr[63:32] = data;
      default: ;
    endcase
    if (addr >= R_KEY0 && addr < R_KEY0 + 32) begin
      m_key[255-32*((addr-R_KEY0)/4)-:32] = data;
      m_key_staged[(addr-R_KEY0)/4] = 1'b1;
    end
  endtask

  task automatic check_all_regs(input string when);
    rd_check(R_ID, 32'h4B444F54);
    rd_check(R_VERSION, 32'h00010000);
    rd_check(R_CTRL, m_ctrl);
    rd_check(R_LOF_THR, m_lof);
    rd_check(R_LOM_THR, m_lom);
    rd_check(R_MISMATCH, m_mismatch);
    rd_check(R_TX_AID, m_tx_aid);
    rd_check(R_RX_AID, m_rx_aid);
    rd_check(R_LOAD_CTR_LO, m_load_ctr[31:0]);
    rd_check(R_LOAD_CTR_HI, m_load_ctr[63:32]);
    rd_check(R_IRQ_EN, m_irq_en);
    rd_check(R_ALARM, m_alarm);
  endtask

  // datapath traffic and its record
  bit traffic = 0;
  longint unsigned cum[ALL_COUNTERS];
  bit recording = 0;
  longint unsigned rec[$][ALL_COUNTERS];
  logic [63:0] rec_val[$][4];

  bit alarm_quiet = 0;

  // counters whose events also set alarms
  function automatic bit sets_alarm(input int k);
    return (k >= 7 && k <= 10) || (k >= 12 && k <= 25);
  endfunction

  function automatic logic [7:0] inc_max(input int k);
    if (alarm_quiet && sets_alarm(k)) return 8'd0;
    if (k == 0) return 8'hFF;
    if (k < 6) return 8'd15;
    if (k < COUNTERS) return 8'd1;
    return 8'd31;
  endfunction

  initial begin
    for (int k = 0; k < ALL_COUNTERS; k++) begin
      inc[k] = 0;
      cum[k] = 0;
    end
    for (int v = 0; v < 4; v++) val[v] = 0;
  end

  always @(negedge clk) begin
    for (int k = 0; k < ALL_COUNTERS; k++)
    inc[k] <= (traffic && $urandom_range(3) != 0) ? $urandom_range(inc_max(k)) : 8'd0;
    for (int v = 0; v < 4; v++) val[v] <= {$urandom(), $urandom()};
  end

  // cumulative counts as the counters see them, cleared by a datapath reset
  always @(posedge clk) begin
    longint unsigned row[ALL_COUNTERS];
    logic [63:0] vrow[4];
    if (!rst_n) begin
      for (int k = 0; k < ALL_COUNTERS; k++) cum[k] = 0;
    end else begin
      for (int k = 0; k < ALL_COUNTERS; k++) cum[k] += inc_eff[k];
    end
    if (recording) begin
      for (int k = 0; k < ALL_COUNTERS; k++) row[k] = cum[k];
      for (int v = 0; v < 4; v++) vrow[v] = val[v];
      rec.push_back(row);
      rec_val.push_back(vrow);
    end
  end

  // datapath monitors: key loads, zeroize, injection
  typedef struct {
    bit rx;
    bit slot;
    logic [255:0] key;
    logic [63:0] ctr;
  } load_t;
  load_t loads[$];
  int zeroizes = 0;
  int inj_pulses[11];
  logic [10:0] inj_last = 0;
  logic prev_tx = 0, prev_rx = 0;
  logic [255:0] prev_key;
  logic [63:0] prev_ctr;
  logic prev_slot;
  bit check_after = 0;
  logic [255:0] pulse_key;
  logic [63:0] pulse_ctr;

  // a reset may clear the key right after its pulse
  always @(posedge clk)
    if (!rst_n) begin
      check_after = 0;
    end else begin
      if (key_ld_tx || key_ld_rx) begin
        load_t l;
        check(!(key_ld_tx && key_ld_rx), "both key load pulses at once");
        check(!(prev_tx || prev_rx), "key load pulse longer than one cycle");
        check(prev_key == key_ld_key && prev_ctr == key_ld_ctr && prev_slot == key_ld_slot,
              "key load fields changed in the cycle before the pulse");
        l.rx   = key_ld_rx;
        l.slot = key_ld_slot;
        l.key  = key_ld_key;
        l.ctr  = key_ld_ctr;
        loads.push_back(l);
        check_after = 1;
        pulse_key   = key_ld_key;
        pulse_ctr   = key_ld_ctr;
      end else if (check_after) begin
        check(key_ld_key == pulse_key && key_ld_ctr == pulse_ctr,
              "key load fields changed in the cycle after the pulse");
        check_after = 0;
      end
      prev_tx   = key_ld_tx;
      prev_rx   = key_ld_rx;
      prev_key  = key_ld_key;
      prev_ctr  = key_ld_ctr;
      prev_slot = key_ld_slot;
      if (zeroize) zeroizes++;
      for (int b = 0; b < 11; b++) inj_pulses[b] += inj[b];
      if (inj != 0) inj_last = inj;
    end

  // deliveries of each alarm event into pclk
  int deliveries[18];
  generate
    for (gi = 0; gi < 18; gi++) begin : g_deliv
      always @(posedge pclk) if (dut.g_event_sync[gi].u_sync.dst_event) deliveries[gi]++;
    end
  endgenerate

  // the handoff register may hold a key only while its command is outstanding
  always @(posedge pclk)
    if (!dut.u_regs.cmd_req)
      check(dut.u_regs.cmd_key == 0,
            "key left in the handoff register with no command outstanding");

  // snapshot checks against the record
  logic [31:0] bank[ALL_COUNTERS];
  logic [63:0] bank_val[4];

  task automatic read_bank();
    logic [31:0] lo, hi;
    bit err;
    for (int k = 0; k < COUNTERS; k++) begin
      rd(R_CNT0 + 4 * k, bank[k], err);
      check(!err, "counter read refused");
    end
    for (int k = 0; k < PRBS_LANES; k++) begin
      rd(R_PRBS0 + 4 * k, bank[COUNTERS+k], err);
      check(!err, "PRBS counter read refused");
    end
    for (int v = 0; v < 4; v++) begin
      rd(R_VAL0 + 8 * v, lo, err);
      rd(R_VAL0 + 8 * v + 4, hi, err);
      bank_val[v] = {hi, lo};
    end
  endtask

  // a snapshot, and the record row that every counter of the bank matches
  task automatic snapshot(input logic [31:0] cmd, input longint unsigned base[ALL_COUNTERS],
                          output int row, input string what);
    rec.delete();
    rec_val.delete();
    recording = 1;
    wr(R_CMD, cmd);
    wait_idle(what);
    recording = 0;
    read_bank();
    row = -1;
    for (int t = 0; t < rec.size() && row < 0; t++) begin
      bit all = 1;
      for (int k = 0; k < ALL_COUNTERS; k++) all &= (bank[k] == 32'(rec[t][k] - base[k]));
      if (all) row = t;
    end
    check(row >= 0, $sformatf("%s: no single cycle matches every counter in the bank", what));
    if (row >= 0) begin
      int vrow = -1;
      for (int t = 0; t < rec_val.size(); t++) begin
        bit all = 1;
        for (int v = 0; v < 4; v++) all &= (bank_val[v] == rec_val[t][v]);
        if (all) vrow = t;
      end
      check(vrow >= 0 && vrow - row >= 0 && vrow - row <= 3, $sformatf(
            "%s: 64-bit values not from the snapshot cycle (%0d, %0d)", what, row, vrow));
    end
  endtask

  // scenarios
  longint unsigned zero_base[ALL_COUNTERS];
  longint unsigned base1[ALL_COUNTERS];

  task automatic release_mg_reset();
    @(posedge pclk);
    #0.05;
    presetn_ext = 1'b1;
  endtask

  task automatic test_first_access_after_mg_reset(input string what, input bit cfg_busy);
    logic [31:0] d;
    bit err;
    // Edges 1 and 2 are still in reset, and edges 3 and 4 see registers but no datapath.
    release_mg_reset();
    rd(R_CTRL, d, err);
    check(err && d == 0, $sformatf("%s: access on edge 2 accepted", what));
    wr(R_CMD, CMD_SNAPSHOT, 1);
    rd_check(R_CTRL, 32'h4);
    rd_check(R_STATUS, status_expected(0, cfg_busy, 1));
  endtask

  task automatic test_registers();
    logic [31:0] d;
    bit err;
    logic [31:0] v;
    // every RW register with random data, read back through the model
    for (int pass = 0; pass < 3; pass++) begin
      wr_cfg(R_CTRL, $urandom());
      wr_cfg(R_LOF_THR, $urandom());
      wr_cfg(R_LOM_THR, $urandom());
      wr_cfg(R_MISMATCH, $urandom());
      wr_cfg(R_TX_AID, $urandom());
      wr_cfg(R_RX_AID, $urandom());
      wr_cfg(R_LOAD_CTR_LO, $urandom());
      wr_cfg(R_LOAD_CTR_HI, $urandom());
      wr_cfg(R_IRQ_EN, 0);
      check_all_regs("walk");
      wait_idle("configuration");
      model_handoff();
      check_cfg("after handoff");
    end

    // two writes in quick succession end with the second set in the datapath
    wr_cfg(R_TX_AID, 32'h1111_2222);
    wr_cfg(R_TX_AID, 32'h3333_4444);
    wr_cfg(R_CTRL, 32'h0000_0005);
    wait_idle("back-to-back configuration");
    model_handoff();
    check_cfg("back-to-back writes");

    // status and lane lock from the datapath
    for (int pass = 0; pass < 4; pass++) begin
      st_bits = $urandom() & 32'hF33FF;
      st_lane_lock = $urandom();
      m_alarm[9:0] |= defects_of(st_bits);
      repeat (4) @(posedge pclk);
      rd_check(R_STATUS, status_expected(0, 0, 1));
      rd_check(R_LANE_LOCK, {12'h0, st_lane_lock});
    end
    st_bits = 20'h1;
    repeat (4) @(posedge pclk);

    // refusals
    wr(12'h008, 1, 1);
    wr(12'h02C, 1, 1);
    wr(12'h088, 1, 1);
    wr(12'h158, 1, 1);
    wr(12'h200, 1, 1);
    wr(12'hFFC, 1, 1);
    rd_check(12'h008, 0, 1);
    rd_check(12'h1D0, 0, 1);
    rd_check(12'h011, 0, 1);
    wr(12'h012, 32'h5, 1);
    wr(R_ID, 1, 1);
    wr(R_VERSION, 1, 1);
    wr(R_STATUS, 1, 1);
    wr(R_LANE_LOCK, 1, 1);
    wr(R_CNT0, 1, 1);
    wr(R_PRBS0 + 8, 1, 1);
    wr(R_VAL0 + 4, 1, 1);
    rd_check(R_CMD, 0, 1);
    rd_check(R_INJECT, 0, 1);
    for (int k = 0; k < 8; k++) rd_check(R_KEY0 + 4 * k, 0, 1);
    apb(1'b1, R_CTRL, 32'h0000_0100, 4'h3, d, err);
    check(err, "partial write accepted");
    rd_check(R_CTRL, m_ctrl);
    pprot = 3'b111;
    rd_check(R_ID, 32'h4B444F54);
    pprot = 3'b000;
    wr(R_CMD, 32'h0, 1);
    wr(R_CMD, CMD_SNAPSHOT | CMD_ZEROIZE, 1);
    wr(R_INJECT, 32'h0, 1);
    wr(R_INJECT, 32'hFFFF_F800, 1);
    check_all_regs("after refusals");
  endtask

  task automatic test_keys();
    logic [255:0] key;
    int n;
    st_bits[10] = 1'b0;
    st_bits[11] = 1'b1;
    repeat (4) @(posedge pclk);

    // stage, check nothing reads back, load transmit slot 1
    for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
    wr_cfg(R_LOAD_CTR_LO, 32'h0000_0005);
    wr_cfg(R_LOAD_CTR_HI, 32'hA5A5_0001);
    for (int k = 0; k < 8; k++) rd_check(R_KEY0 + 4 * k, 0, 1);
    rd_check(R_STATUS, status_expected(0, 0, 1));
    key = m_key;
    n   = loads.size();
    wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1);
    m_key = 0;
    m_key_staged = 0;
    m_load_ctr = 0;
    rd_check(R_STATUS, status_expected(1, 0, 1));
    wait_idle("key load");
    check(loads.size() == n + 1, "no key load pulse");
    if (loads.size() == n + 1) begin
      check(
          !loads[n].rx && loads[n].slot && loads[n].key == key && loads[n].ctr == 64'hA5A5_0001_0000_0005,
          "transmit key load carried the wrong key, slot or counter");
    end
    rd_check(R_STATUS, status_expected(0, 0, 1));
    rd_check(R_LOAD_CTR_LO, 0);
    rd_check(R_LOAD_CTR_HI, 0);
    check(key_ld_key == 0 && key_ld_ctr == 0, "key still on the load bus after the load");

    // the staging was cleared: a receive load now carries zeros, into the active receive slot
    wr(R_CMD, CMD_KEY_LOAD | CMD_DIR_RX | CMD_SLOT1);
    wait_idle("receive key load");
    check(
        loads.size() == n + 2 && loads[n+1].rx && loads[n+1].slot && loads[n+1].key == 0 &&
          loads[n+1].ctr == 0,
        "receive load after a load did not carry cleared staging");

    // the active transmit slot is refused while it holds a key, and keeps the staging
    wr_cfg(R_KEY0 + 12, 32'hDEAD_BEEF);
    st_bits[13:12] = 2'b11;
    repeat (4) @(posedge pclk);
    wr(R_CMD, CMD_KEY_LOAD, 1);
    st_bits[10] = 1'b1;
    repeat (4) @(posedge pclk);
    wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1, 1);
    rd_check(R_STATUS, status_expected(0, 0, 1));
    st_bits[13:12] = 2'b00;
    repeat (4) @(posedge pclk);

    // a busy key engine is refused for its own direction only
    st_bits[18] = 1'b1;
    repeat (4) @(posedge pclk);
    wr(R_CMD, CMD_KEY_LOAD, 1);
    st_bits[18] = 1'b0;
    st_bits[19] = 1'b1;
    repeat (4) @(posedge pclk);
    wr(R_CMD, CMD_KEY_LOAD | CMD_DIR_RX, 1);
    st_bits[19] = 1'b0;
    repeat (4) @(posedge pclk);
    check(loads.size() == n + 2, "a refused load pulsed");

    // transmit slot 0 while slot 1 is active
    key = m_key;
    wr(R_CMD, CMD_KEY_LOAD);
    m_key = 0;
    m_key_staged = 0;
    m_load_ctr = 0;
    // a second command while the first is in flight is refused
    wr(R_INJECT, 32'h1, 1);
    wait_idle("second transmit load");
    check(loads.size() == n + 3 && !loads[n+2].rx && !loads[n+2].slot && loads[n+2].key == key,
          "transmit load of slot 0");

    // zeroize clears the staging and pulses once
    for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
    wr_cfg(R_LOAD_CTR_LO, 32'h77);
    n = zeroizes;
    wr(R_CMD, CMD_ZEROIZE);
    m_key = 0;
    m_key_staged = 0;
    m_load_ctr = 0;
    wait_idle("zeroize");
    check(zeroizes == n + 1, "zeroize did not pulse once");
    rd_check(R_STATUS, status_expected(0, 0, 1));
    rd_check(R_LOAD_CTR_LO, 0);

    // the active transmit slot may be loaded while it holds no key
    n = loads.size();
    for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, 32'h1000_0000 + k);
    wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1);
    m_key = 0;
    m_key_staged = 0;
    m_load_ctr = 0;
    wait_idle("load of the empty active slot");
    check(loads.size() == n + 1 && !loads[n].rx && loads[n].slot,
          "empty active transmit slot not loaded");

    // error insertion, all requested lines in one cycle
    for (int b = 0; b < 11; b++) inj_pulses[b] = 0;
    wr(R_INJECT, 32'h555);
    wait_idle("inject");
    wr(R_INJECT, 32'h2AA);
    wait_idle("inject");
    for (int b = 0; b < 11; b++)
      check(inj_pulses[b] == 1, $sformatf("injection line %0d pulsed %0d times", b, inj_pulses[b]));
    check(inj_last == 11'h2AA, "injection lines not pulsed together");
  endtask

  // A load of the transmit slot switched away from is refused while that slot's own in-use bit
  // is set, which STATUS shows as TX_SLOT_DRAIN. Receive loads and the active slot keep their rules.
  task automatic test_drain();
    logic [31:0] s;
    bit err;
    int n = loads.size();
    st_bits[10] = 1'b1;
    st_bits[13:12] = 2'b11;
    st_in_use = 2'b11;
    for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
    repeat (4) @(posedge pclk);
    rd(R_STATUS, s, err);
    check(!err && s[ST_TX_SLOT_DRAIN], "TX_SLOT_DRAIN clear while transmit slot 0 drains");
    rd_check(R_STATUS, status_expected(0, 0, 1));
    wr(R_CMD, CMD_KEY_LOAD, 1);
    wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1, 1);
    wr(R_CMD, CMD_KEY_LOAD | CMD_DIR_RX);
    m_key = 0;
    m_key_staged = 0;
    m_load_ctr = 0;
    wait_idle("receive load while transmit slot 0 drains");
    check(loads.size() == n + 1 && loads[n].rx && !loads[n].slot, "receive load refused while a transmit slot drains");

    // the active slot's own bit does not drain it, so the other slot loads
    st_bits[10] = 1'b0;
    st_in_use = 2'b01;
    repeat (4) @(posedge pclk);
    rd_check(R_STATUS, status_expected(0, 0, 1));
    wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1);
    wait_idle("load of the idle transmit slot");
    check(loads.size() == n + 2 && !loads[n+1].rx && loads[n+1].slot, "idle transmit slot 1 not loaded");

    // slot 0 drains after a switch to slot 1, and loads once its bit clears
    st_bits[10] = 1'b1;
    repeat (4) @(posedge pclk);
    rd_check(R_STATUS, status_expected(0, 0, 1));
    wr(R_CMD, CMD_KEY_LOAD, 1);
    st_in_use = 2'b00;
    repeat (4) @(posedge pclk);
    rd(R_STATUS, s, err);
    check(!err && !s[ST_TX_SLOT_DRAIN], "TX_SLOT_DRAIN set after transmit slot 0 drained");
    wr(R_CMD, CMD_KEY_LOAD);
    wait_idle("load of the drained transmit slot");
    check(loads.size() == n + 3 && !loads[n+2].rx && !loads[n+2].slot, "drained transmit slot 0 not loaded");
    st_bits[10] = 1'b0;
    st_bits[13:12] = 2'b00;
    repeat (4) @(posedge pclk);
  endtask

  task automatic test_snapshots();
    int row;
    logic [31:0] d;
    bit err;
    traffic = 1;
    repeat (50) @(posedge clk);

    // atomic snapshot with every counter moving
    snapshot(CMD_SNAPSHOT, zero_base, row, "snapshot");

    // a read of the bank during a snapshot is refused
    wr(R_CMD, CMD_SNAPSHOT);
    rd(R_CNT0, d, err);
    check(err, "bank read during a snapshot accepted");
    wait_idle("snapshot");

    // snapshot-and-clear, then a snapshot: the two banks add up to one running count
    snapshot(CMD_SNAPSHOT_CLEAR, zero_base, row, "snapshot and clear");
    for (int k = 0; k < ALL_COUNTERS; k++) base1[k] = bank[k];
    repeat (100) @(posedge clk);
    snapshot(CMD_SNAPSHOT, base1, row, "snapshot after clear");
    traffic = 0;
    repeat (20) @(posedge clk);
  endtask

  task automatic test_saturation();
    int row;
    longint unsigned base[ALL_COUNTERS];
    // counter 0 preset near the top must stop at 32 bits of ones
    force dut.u_cnt.g_cnt[0].count_q = 32'hFFFF_FF00;
    @(posedge clk);
    release dut.u_cnt.g_cnt[0].count_q;
    traffic = 1;
    repeat (40) @(posedge clk);
    traffic = 0;
    repeat (10) @(posedge clk);
    wr(R_CMD, CMD_SNAPSHOT);
    wait_idle("saturation");
    rd_check(R_CNT0, 32'hFFFF_FFFF);
    wr(R_CMD, CMD_SNAPSHOT_CLEAR);
    wait_idle("clear after saturation");
    for (int k = 0; k < ALL_COUNTERS; k++) cum[k] = 0;
  endtask

  task automatic pulse_event(input int k, input int gap);
    @(negedge clk);
    ev_alarm[k] = 1'b1;
    @(negedge clk);
    ev_alarm[k] = 1'b0;
    repeat (gap - 1) @(negedge clk);
    if (gap > 0) begin
      ev_alarm[k] = 1'b1;
      @(negedge clk);
      ev_alarm[k] = 1'b0;
    end
  endtask

  task automatic test_alarms();
    logic [31:0] d;
    bit err;
    int delivered;
    st_bits = 20'h1;
    repeat (6) @(posedge pclk);
    wr(R_ALARM, 32'hFFF_FFFF);
    m_alarm = 0;
    rd_check(R_ALARM, 0);

    // an event sets its bit, W1C clears it, irq follows the enable
    wr_cfg(R_IRQ_EN, 32'h1 << AL_SKEW_ERR);
    pulse_event(0, 0);
    repeat (12) @(posedge pclk);
    m_alarm[AL_SKEW_ERR] = 1;
    rd_check(R_ALARM, m_alarm);
    check(irq == 1'b1, "irq low with an enabled alarm");
    wr(R_ALARM, 32'h1 << AL_FAS_ERR);
    rd_check(R_ALARM, m_alarm);
    wr(R_ALARM, 32'h1 << AL_SKEW_ERR);
    m_alarm[AL_SKEW_ERR] = 0;
    rd_check(R_ALARM, m_alarm);
    @(posedge pclk);
    check(irq == 1'b0, "irq high after the clear");

    // a disabled alarm raises no interrupt
    pulse_event(9, 0);
    repeat (12) @(posedge pclk);
    m_alarm[19] = 1;
    rd_check(R_ALARM, m_alarm);
    check(irq == 1'b0, "irq from a disabled alarm");
    wr(R_ALARM, m_alarm);
    m_alarm   = 0;

    // two events a cycle apart both arrive, so a clear between them cannot lose the second
    delivered = deliveries[2];
    pulse_event(2, 1);
    repeat (40) @(posedge pclk);
    check(deliveries[2] == delivered + 2, $sformatf(
          "two events a cycle apart gave %0d deliveries", deliveries[2] - delivered));
    m_alarm[AL_FAS_ERR] = 1;
    rd_check(R_ALARM, m_alarm);
    wr(R_ALARM, m_alarm);
    m_alarm = 0;

    // the four security delay buffer events, each on its own bit
    for (int k = 14; k < 18; k++) begin
      pulse_event(k, 0);
      repeat (12) @(posedge pclk);
      m_alarm[10+k] = 1;
      rd_check(R_ALARM, m_alarm);
      wr(R_ALARM, 32'h1 << (10 + k));
      m_alarm[10+k] = 0;
      rd_check(R_ALARM, m_alarm);
    end

    // a defect bit cannot be cleared while the defect lasts
    wr_cfg(R_IRQ_EN, 32'h1 << AL_LOF);
    st_bits[2] = 1'b1;
    repeat (5) @(posedge pclk);
    m_alarm[AL_LOF] = 1;
    wr(R_ALARM, 32'h1 << AL_LOF);
    rd_check(R_ALARM, m_alarm);
    check(irq == 1'b1, "irq low during LOF");
    st_bits[2] = 1'b0;
    repeat (5) @(posedge pclk);
    wr(R_ALARM, 32'h1 << AL_LOF);
    m_alarm[AL_LOF] = 0;
    rd_check(R_ALARM, m_alarm);
    wr_cfg(R_IRQ_EN, 0);
  endtask

  task automatic test_dp_reset();
    int row;
    logic [31:0] d;
    bit err;
    int n;
    // datapath reset in mid-traffic with a key load in flight
    alarm_quiet = 1;
    wr_cfg(R_CTRL, 32'h0000_0169);
    wr_cfg(R_RX_AID, 32'h5EED_0001);
    wait_idle("before datapath reset");
    model_handoff();
    wr_cfg(R_IRQ_EN, 32'h1 << AL_VERD_LOST);
    pulse_event(8, 0);
    repeat (12) @(posedge pclk);
    m_alarm[AL_VERD_LOST] = 1;
    st_bits[10] = 1'b0;
    repeat (4) @(posedge pclk);
    traffic = 1;
    repeat (30) @(posedge clk);
    for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
    n = loads.size();
    wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1);
    m_key = 0;
    m_key_staged = 0;
    m_load_ctr = 0;
    @(negedge clk);
    rst_n_ext = 1'b0;
    repeat (3) @(posedge pclk);
    model_dp_reset();
    check_cfg("during datapath reset");
    check(!key_ld_tx && !key_ld_rx && !zeroize && inj == 0, "command pulse during datapath reset");
    rd_check(R_STATUS, status_expected(0, 1, 0));
    rd_check(R_CNT0, 0, 1);
    wr(R_CMD, CMD_SNAPSHOT, 1);
    rd_check(R_ALARM, m_alarm);
    check(irq == 1'b1, "irq lost in datapath reset");
    check(loads.size() == n, "key load completed although the datapath was reset");
    repeat (6) @(posedge pclk);

    // first access after the release: registers kept, commands refused until DP_READY
    @(posedge pclk);
    #0.05;
    rst_n_ext = 1'b1;
    wr(R_CMD, CMD_SNAPSHOT, 1);
    check_all_regs("after datapath reset");
    wait_idle("after datapath reset");
    model_handoff();
    check_cfg("handoff after datapath reset");
    check(loads.size() == n, "aborted key load came out after the reset");

    // counters restarted from zero at the reset
    snapshot(CMD_SNAPSHOT, zero_base, row, "snapshot after datapath reset");
    traffic = 0;
    wr_cfg(R_IRQ_EN, 0);
    wr(R_ALARM, 32'hFFF_FFFF);
    m_alarm = 0;
  endtask

  task automatic test_mg_reset();
    int row;
    longint unsigned base[ALL_COUNTERS];
    logic [31:0] d;
    bit err;
    // management reset in mid-traffic: counters run on, configuration stays in the datapath
    wr_cfg(R_CTRL, 32'h0000_0013);
    wr_cfg(R_TX_AID, 32'hABCD_0123);
    wr_cfg(R_IRQ_EN, 32'h1 << AL_SKEW_ERR);
    wait_idle("before management reset");
    model_handoff();
    pulse_event(0, 0);
    repeat (12) @(posedge pclk);
    m_alarm[AL_SKEW_ERR] = 1;
    check(irq == 1'b1, "irq low before management reset");
    traffic = 1;
    snapshot(CMD_SNAPSHOT_CLEAR, zero_base, row, "clear before management reset");
    for (int k = 0; k < ALL_COUNTERS; k++) base[k] = bank[k];
    #3.1;
    presetn_ext = 1'b0;
    repeat (4) @(posedge pclk);
    check(irq == 1'b0, "irq high in management reset");
    rd(R_CTRL, d, err);
    check(err && d == 0, "access accepted in management reset");
    check_cfg("during management reset");
    repeat (4) @(posedge clk);
    model_mg_reset();
    test_first_access_after_mg_reset("management reset", 0);
    check_all_regs("after management reset");
    check_cfg("after management reset");

    // the counters were not cleared: the bank continues the running count
    snapshot(CMD_SNAPSHOT, base, row, "snapshot across management reset");
    traffic = 0;

    // the first configuration write hands over the whole set
    wr_cfg(R_RX_AID, 32'h0F0F_0F0F);
    wait_idle("first write after management reset");
    model_handoff();
    check_cfg("first write after management reset");
  endtask

  // a datapath reset at a sweep of delays after a key load
  task automatic test_dp_reset_in_flight();
    int carried = 0;
    int dropped = 0;
    alarm_quiet = 1;
    for (int delay = 0; delay < 16; delay++) begin
      logic [255:0] key;
      int n;
      for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
      wr_cfg(R_LOAD_CTR_LO, delay);
      wait_idle("before the datapath reset sweep");
      key = m_key;
      n   = loads.size();
      wr(R_CMD, CMD_KEY_LOAD | CMD_DIR_RX);
      m_key = 0;
      m_key_staged = 0;
      m_load_ctr = 0;
      repeat (delay) @(posedge clk);
      #0.3;
      rst_n_ext = 1'b0;
      repeat (4) @(posedge pclk);
      model_dp_reset();
      check_cfg("in the datapath reset sweep");
      @(posedge pclk);
      #0.05;
      rst_n_ext = 1'b1;
      wait_idle("after the datapath reset sweep");
      model_handoff();
      check_cfg("after the datapath reset sweep");
      rd_check(R_STATUS, status_expected(0, 0, 1));
      check(loads.size() == n || loads.size() == n + 1, $sformatf(
            "delay %0d: %0d key loads", delay, loads.size() - n));
      if (loads.size() == n + 1) begin
        carried++;
        check(loads[n].rx && !loads[n].slot && loads[n].key == key && loads[n].ctr == 64'(delay),
              $sformatf("delay %0d: receive key load cut by the datapath reset", delay));
      end else begin
        dropped++;
      end
    end
    $display("datapath reset sweep: %0d loads carried out, %0d dropped", carried, dropped);
    check(carried > 0 && dropped > 0, $sformatf(
          "reset sweep carried %0d loads and dropped %0d", carried, dropped));
    alarm_quiet = 0;
  endtask

  // shortest and longest hold after rst_n alone
  int hold_min = 1000;
  int hold_max = 0;
  int hold_count = 0;

  // The datapath hold after a datapath reset, alone or with a management reset that ends later.
  // The first access starts right after the release, or one pclk cycle later so that it completes
  // on the edge after DP_READY sets, while the datapath is still held.
  task automatic test_dp_hold(input bit with_mg_reset, input bit late_access);
    int clk_cycles = 0;
    int pclk_edges = 0;
    int edges_held = 0;
    int held_accesses = 0;
    bit released = 0;
    logic [31:0] d;
    bit err;

    // a set that differs from the reset values in every field the top-level test uses
    alarm_quiet = 1;
    wr_cfg(R_CTRL, 32'h0000_0125);
    wr_cfg(R_LOF_THR, 32'h0003_0005);
    wr_cfg(R_LOM_THR, 32'h0004_0006);
    wait_idle("before the held reset");
    model_handoff();
    check_cfg("before the held reset");
    check(dp_hold === 1'b0, "datapath held in normal operation");

    @(negedge clk);
    #0.3;
    rst_n_ext = 1'b0;
    if (with_mg_reset) presetn_ext = 1'b0;
    #0.1;
    check(dp_hold === 1'b1, "no hold as the datapath reset asserts");
    repeat (6) @(posedge pclk);
    model_dp_reset();
    check_cfg("during the held reset");
    // A release early in the pclk cycle puts DP_READY on edge 2 and the end of the hold after edge 3.
    @(posedge pclk);
    #(late_access ? 0.05 : 0.1 * $urandom_range(1, 99));
    rst_n_ext = 1'b1;
    if (with_mg_reset) begin
      // the datapath stays held for as long as the registers are in reset
      repeat (8) @(posedge pclk);
      check(dp_hold === 1'b1, "hold ended while the management side was in reset");
      model_mg_reset();
      alarm_quiet = 1;
      release_mg_reset();
    end
    model_handoff();

    fork
      // clk side: reset values during the hold, the written set from its first free cycle
      begin
        while (!released) begin
          @(negedge clk);
          clk_cycles++;
          if (dp_hold) begin
            if (!with_mg_reset) check(cfg_lof_set == 16'h0A08, "hold without the reset values");
          end else begin
            released   = 1;
            edges_held = pclk_edges;
            check_cfg("first cycle after the hold");
          end
          check(clk_cycles < 100, "hold never ended");
          if (clk_cycles >= 100) released = 1;
        end
      end
      begin
        while (!released) begin
          @(posedge pclk);
          pclk_edges++;
        end
      end

      // APB side: every access that completes while the datapath is held sees CFG_BUSY
      begin
        if (late_access) begin
          @(posedge pclk);
          apb(1'b1, R_CMD, CMD_SNAPSHOT, 4'hF, d, err);
          check(dp_hold === 1'b1, "the access on pclk edge 3 completed after the hold");
          check(!err, "command refused on the edge after DP_READY set");
          held_accesses++;
        end
        while (dp_hold) begin
          rd(R_STATUS, d, err);
          if (!dp_hold) break;
          held_accesses++;
          if (with_mg_reset && err) begin
            check(d == 0, "read data with pslverr in the management reset");
          end else begin
            check(!err && d[ST_CFG_BUSY], $sformatf("STATUS %08x during the hold", d));
            check(d == status_expected(d[ST_CMD_BUSY], 1, d[ST_DP_READY]), $sformatf(
                  "STATUS %08x during the hold", d));
          end
        end
      end
    join

    $display(
        "datapath hold%s: ends %0d clk cycles after the release, after pclk edge %0d, %0d accesses completed in it",
        with_mg_reset ? " after both resets" : "", clk_cycles, edges_held, held_accesses);

    if (!with_mg_reset) begin
      hold_min = clk_cycles < hold_min ? clk_cycles : hold_min;
      hold_max = clk_cycles > hold_max ? clk_cycles : hold_max;
      hold_count++;
    end

    // the handoff leaves on the edge after DP_READY sets and lands before the next one
    if (with_mg_reset)
      check(edges_held == 5, $sformatf("hold ended after pclk edge %0d of presetn", edges_held));
    else
      check(edges_held == 3 || edges_held == 4, $sformatf(
            "hold ended after pclk edge %0d of rst_n", edges_held));
    check(held_accesses > 0, "no access completed during the hold");
    wait_idle("after the hold");
    check_cfg("after the hold");
    check(dp_hold === 1'b0, "held after the handoff");
    alarm_quiet = 0;
  endtask

  // a management reset at a sweep of delays after a key load and a configuration write
  task automatic test_mg_reset_in_flight();
    int carried = 0;
    int dropped = 0;
    alarm_quiet = 1;
    st_bits[10] = 1'b0;
    repeat (4) @(posedge pclk);
    for (int delay = 0; delay < 16; delay++) begin
      logic [255:0] key;
      logic [ 31:0] old_aid;
      logic [ 31:0] new_aid;
      logic [31:0] sent_ctrl, sent_lof, sent_lom, sent_mismatch, sent_rx_aid;
      int n;
      for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
      wr_cfg(R_LOAD_CTR_LO, delay);
      wr_cfg(R_LOAD_CTR_HI, 32'hC0DE_0000);
      wait_idle("before the reset sweep");
      key = m_key;
      old_aid = cfg_tx_aid;
      new_aid = $urandom();
      n = loads.size();
      wr_cfg(R_TX_AID, new_aid);
      sent_ctrl = m_ctrl;
      sent_lof = m_lof;
      sent_lom = m_lom;
      sent_mismatch = m_mismatch;
      sent_rx_aid = m_rx_aid;
      wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1);
      repeat (delay) @(posedge clk);
      #0.3;
      presetn_ext = 1'b0;
      repeat (4) @(posedge pclk);
      release_mg_reset();
      model_mg_reset();
      wait_idle("after the reset sweep");

      // the load came out once with what was written, or not at all
      check(loads.size() == n || loads.size() == n + 1, $sformatf(
            "delay %0d: %0d key loads", delay, loads.size() - n));
      if (loads.size() == n + 1) begin
        carried++;
        check(
            !loads[n].rx && loads[n].slot && loads[n].key == key &&
                  loads[n].ctr == {32'hC0DE_0000, 32'(delay)},
            $sformatf("delay %0d: key load cut by the management reset", delay));
      end else begin
        dropped++;
      end

      // the datapath kept a whole configuration, old or new
      check(cfg_tx_aid == old_aid || cfg_tx_aid == new_aid, $sformatf(
            "delay %0d: datapath AID %08x is neither old nor new", delay, cfg_tx_aid));
      if (cfg_tx_aid == new_aid) begin
        d_ctrl = sent_ctrl;
        d_lof = sent_lof;
        d_lom = sent_lom;
        d_mismatch = sent_mismatch;
        d_tx_aid = new_aid;
        d_rx_aid = sent_rx_aid;
      end
      check_cfg("after the reset sweep");
    end
    $display("management reset sweep: %0d loads carried out, %0d dropped", carried, dropped);
    check(carried > 0 && dropped > 0, $sformatf(
          "reset sweep carried %0d loads and dropped %0d", carried, dropped));
    alarm_quiet = 0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int k = 0; k < ALL_COUNTERS; k++) zero_base[k] = 0;
    model_mg_reset();
    model_dp_reset();

    repeat (4) @(posedge pclk);
    rst_n_ext = 1'b1;
    repeat (2) @(posedge pclk);
    test_first_access_after_mg_reset("power-up", 1);
    wait_idle("power-up");
    check_cfg("power-up");

    test_registers();
    test_keys();
    test_drain();
    test_snapshots();
    test_saturation();
    test_alarms();
    test_dp_reset();
    test_mg_reset();
    test_mg_reset_in_flight();
    test_dp_reset_in_flight();
    for (int pass = 0; pass < 16; pass++) test_dp_hold(0, 0);
    test_dp_hold(0, 1);
    test_dp_hold(1, 0);
    $display("datapath hold after rst_n alone: %0d to %0d clk cycles over %0d releases", hold_min,
             hold_max, hold_count);

    $display("checks %0d errors %0d, key loads %0d", checks, errors, loads.size());
    if (errors == 0) $display("KD-PASS tb_mgt");
    else $display("KD-FAIL tb_mgt: %0d errors", errors);
    $finish;
  end

  initial begin
    #2ms;
    $error("timeout");
    $finish;
  end

endmodule
