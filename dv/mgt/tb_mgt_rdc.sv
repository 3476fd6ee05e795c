// Resets of one domain alone placed next to the other domain's takes
`timescale 1ns / 1ps
module tb_mgt_rdc;

  localparam [11:0] R_CTRL = 12'h010;
  localparam [11:0] R_TX_AID = 12'h020;
  localparam [11:0] R_CMD = 12'h030;
  localparam [11:0] R_KEY0 = 12'h040;
  localparam [11:0] R_LOAD_CTR_LO = 12'h060;
  localparam [11:0] R_LOAD_CTR_HI = 12'h064;
  localparam [11:0] R_STATUS = 12'h070;
  localparam [11:0] R_TTI_ADDR = 12'h220;
  localparam [11:0] R_KEX_CTRL = 12'h400;

  // bank rows that the events below keep nonzero
  localparam BANK_READS = 7;
  localparam logic [11:0] R_BANK[BANK_READS] = '{
      12'h100,  // CNT_FEC_CORR
      12'h12C,  // CNT_TX_SMF
      12'h19C,  // PRBS_ERR7
      12'h310,  // CNT_TCM3_BIP
      12'h1E0,  // TX_CTR0_LO
      12'h1E4,  // TX_CTR0_HI
      12'h1FC  // RX_FLOOR1_HI
  };

  localparam [31:0] CMD_KEY_LOAD_SLOT1 = 32'h204;
  localparam [31:0] CMD_TTI_READ = 32'h20;
  localparam [31:0] CMD_SNAPSHOT = 32'h1;
  localparam ST_CMD_BUSY = 20;
  localparam ST_CFG_BUSY = 21;
  localparam ST_DP_READY = 22;

  localparam real CLK_PERIOD = 2.353;
  localparam real PCLK_PERIOD = 10.0;
  localparam ROUNDS = 12;

  int unsigned seed;

  reg clk = 1'b0;
  reg pclk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    #(0.1 + 0.37 * (seed % 27));
    forever #(PCLK_PERIOD / 2) pclk = ~pclk;
  end

  // resets released inside the block as the top does it
  reg  rst_n_ext = 1'b0;
  reg  presetn_ext = 1'b0;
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
  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;

  // datapath side
  wire         key_ld_tx;
  wire [255:0] key_ld_key;
  wire [ 63:0] key_ld_ctr;
  wire         win_rd;
  wire         win_wr;
  wire         win_validate;
  wire         win_invalidate;
  reg          win_done = 1'b0;
  reg  [  7:0] win_rdata = '0;

  always @(posedge clk) begin
    win_done  <= win_rd || win_wr || win_validate || win_invalidate;
    win_rdata <= 8'(1 + $urandom_range(0, 254));
  end

  // channel words: offered all the time on transmit, one each 40 clk cycles on receive
  reg  [ 31:0] kex_tx_word = 32'h1234_5678;
  wire         kex_tx_take;
  reg          gcc_tx_pop = 1'b0;
  reg          gcc_rx_valid = 1'b0;
  reg  [ 31:0] gcc_rx_word = '0;
  int          clk_count = 0;

  always @(posedge pclk) if (kex_tx_take) kex_tx_word <= $urandom;

  always @(posedge clk) begin
    clk_count <= clk_count + 1;
    gcc_tx_pop <= (clk_count % 23) == 0;
    gcc_rx_valid <= (clk_count % 40) == 0;
    if ((clk_count % 40) == 0) gcc_rx_word <= $urandom;
  end

  // counter events, so that the bank rows read below are nonzero
  reg [ 7:0] ev_fec_corr = '0;
  reg        ev_tx_smf = 1'b0;
  reg [99:0] ev_prbs_err = '0;
  reg [23:0] ev_tcm_bip = '0;
  reg [63:0] val_tx_ctr0 = 64'h0000_0003_8000_0000;
  reg [63:0] val_rx_floor1 = 64'h0000_0001_0000_0000;

  always @(posedge clk) begin
    ev_fec_corr <= 8'(clk_count % 3);
    ev_tx_smf <= (clk_count % 7) == 0;
    ev_prbs_err[35+:5] <= 5'((clk_count % 4) == 0);
    ev_tcm_bip[8+:4] <= (clk_count % 5) == 0 ? 4'd2 : 4'd0;
    val_tx_ctr0 <= val_tx_ctr0 + 64'd1;
    val_rx_floor1 <= val_tx_ctr0 - 64'd40;
  end

  kd_mgt dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pclk                (pclk),
      .presetn             (presetn),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (4'hF),
      .pprot               (3'd0),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (),
      .cfg_secure          (),
      .cfg_ais_on_fail     (),
      .cfg_fec_corr_en     (),
      .cfg_prbs_gen_en     (),
      .cfg_prbs_chk_en     (),
      .cfg_lpbk_ne         (),
      .cfg_lpbk_fe         (),
      .cfg_tx_slot         (),
      .cfg_tx_aid          (),
      .cfg_rx_aid          (),
      .cfg_lof_set         (),
      .cfg_lof_clr         (),
      .cfg_lom_set         (),
      .cfg_lom_clr         (),
      .cfg_mismatch_limit  (),
      .cfg_tcm_tx_mode     (),
      .cfg_tcm_rx_mode     (),
      .cfg_tcm_dm_mode     (),
      .cfg_tcm_ais_en      (),
      .cfg_tcm_bdi_en      (),
      .cfg_tcm_tim_act     (),
      .cfg_sm_tim_act      (),
      .cfg_pm_tim_act      (),
      .cfg_tim_mode        (),
      .dp_hold             (),
      .key_ld_tx           (key_ld_tx),
      .key_ld_rx           (),
      .key_ld_slot         (),
      .key_ld_key          (key_ld_key),
      .key_ld_ctr          (key_ld_ctr),
      .zeroize             (),
      .inj_sm_bip          (),
      .inj_fec_sym         (),
      .inj_tag             (),
      .inj_lrx_ecc_single  (),
      .inj_lrx_ecc_double  (),
      .inj_fdec_ecc_single (),
      .inj_fdec_ecc_double (),
      .inj_stx_ecc_single  (),
      .inj_stx_ecc_double  (),
      .inj_srx_ecc_single  (),
      .inj_srx_ecc_double  (),
      .inj_tti_ecc_single  (),
      .inj_tti_ecc_double  (),
      .inj_tcm_bip         (),
      .dm_start            (),
      .dm_level            (),
      .win_wr              (win_wr),
      .win_rd              (win_rd),
      .win_validate        (win_validate),
      .win_invalidate      (win_invalidate),
      .win_table           (),
      .win_layer           (),
      .win_byte            (),
      .win_wdata           (),
      .win_done            (win_done),
      .win_rdata           (win_rdata),
      .win_rvalid          (1'b1),
      .win_runcorr         (1'b0),
      .st_lane_lock        (20'd0),
      .st_lane_align       (1'b1),
      .st_oof              (1'b0),
      .st_lof              (1'b0),
      .st_oom              (1'b0),
      .st_lom              (1'b0),
      .st_ais              (1'b0),
      .st_lck              (1'b0),
      .st_oci              (1'b0),
      .st_sm_bdi           (1'b0),
      .st_pm_bdi           (1'b0),
      .st_tx_slot_active   (1'b0),
      .st_rx_slot_active   (1'b0),
      .st_rx_state         (2'd0),
      .st_tx_slot_ready    (2'd0),
      .st_rx_slot_ready    (2'd0),
      .st_tx_key_busy      (1'b0),
      .st_rx_key_busy      (1'b0),
      .st_tx_slot_in_use   (2'd0),
      .val_tx_ctr0         (val_tx_ctr0),
      .val_tx_ctr1         (64'd0),
      .val_rx_floor0       (64'd0),
      .val_rx_floor1       (val_rx_floor1),
      .st_tcm_ltc          (6'd0),
      .st_tcm_ais          (6'd0),
      .st_tcm_lck          (6'd0),
      .st_tcm_oci          (6'd0),
      .st_tcm_iae          (6'd0),
      .st_tcm_biae         (6'd0),
      .st_tcm_bdi          (6'd0),
      .st_tcm_tsf          (6'd0),
      .st_dm_running       (6'd0),
      .st_dm_done          (6'd0),
      .st_dm_failed        (6'd0),
      .val_dm_result       (96'd0),
      .st_tti_tim          (8'd0),
      .st_tti_tx_valid     (7'd0),
      .st_tti_exp_valid    (8'd0),
      .st_tti_rx_valid     (8'd0),
      .ev_fec_corr         (ev_fec_corr),
      .ev_fec_uncorr       (4'd0),
      .ev_sm_bip           (4'd0),
      .ev_sm_bei           (4'd0),
      .ev_pm_bip           (4'd0),
      .ev_pm_bei           (4'd0),
      .ev_verd_pass        (1'b0),
      .ev_verd_mismatch    (1'b0),
      .ev_verd_replay      (1'b0),
      .ev_verd_nokey       (1'b0),
      .ev_verd_lost        (1'b0),
      .ev_tx_smf           (ev_tx_smf),
      .ev_tx_break         (1'b0),
      .ev_sof_err          (1'b0),
      .ev_mfas_err         (1'b0),
      .ev_fas_err          (1'b0),
      .ev_skew_err         (1'b0),
      .ev_lane_slip        (1'b0),
      .ev_lrx_ecc_corr     (1'b0),
      .ev_lrx_ecc_uncorr   (1'b0),
      .ev_fdec_ecc_corr    (1'b0),
      .ev_fdec_ecc_uncorr  (1'b0),
      .ev_stx_ecc_corr     (1'b0),
      .ev_stx_ecc_uncorr   (1'b0),
      .ev_srx_ecc_corr     (1'b0),
      .ev_srx_ecc_uncorr   (1'b0),
      .ev_prbs_err         (ev_prbs_err),
      .ev_tcm_bip          (ev_tcm_bip),
      .ev_tcm_bei          (24'd0),
      .ev_dm_done          (6'd0),
      .ev_dm_failed        (6'd0),
      .ev_tti_ecc_corr     (1'b0),
      .ev_tti_ecc_uncorr   (1'b0),
      .kex_reg_req         (),
      .kex_reg_write       (),
      .kex_reg_addr        (),
      .kex_reg_wdata       (),
      .kex_reg_strb        (),
      .kex_reg_rdata       (32'd0),
      .kex_reg_err         (1'b0),
      .kex_key_ld_tx       (),
      .kex_key_ld_rx       (),
      .kex_key_ld_key      (),
      .kex_key_ld_seq      (),
      .kex_key_ld_refuse   (1'b0),
      .kex_zeroize         (),
      .kex_snap            (),
      .kex_snap_clear      (),
      .kex_inj_tag         (),
      .kex_inj_tx_single   (),
      .kex_inj_tx_double   (),
      .kex_inj_rx_single   (),
      .kex_inj_rx_double   (),
      .kex_irq             (1'b0),
      .kex_tx_en           (1'b1),
      .kex_rx_en           (1'b1),
      .kex_line_tx_word    (kex_tx_word),
      .kex_line_tx_valid   (1'b1),
      .kex_line_tx_take    (kex_tx_take),
      .kex_line_ready      (),
      .kex_line_tx_underrun(),
      .kex_line_rx_valid   (),
      .kex_line_rx_word    (),
      .kex_line_rx_gap     (),
      .gcc_tx_en           (),
      .gcc_tx_word         (),
      .gcc_tx_avail        (),
      .gcc_tx_pop          (gcc_tx_pop),
      .gcc_rx_en           (),
      .gcc_rx_valid        (gcc_rx_valid),
      .gcc_rx_word         (gcc_rx_word),
      .gcc_rx_gap          (1'b0)
  );

  int errors = 0;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // A key load is carried out exactly as staged or not at all.
  logic [255:0] staged_key = '0;
  logic [ 63:0] staged_ctr = '0;
  int loads = 0;

  always @(posedge clk) begin
    if (rst_n && key_ld_tx) begin
      loads++;
      check(key_ld_key == staged_key && key_ld_ctr == staged_ctr, $sformatf(
            "key load at %0t ns with key %064x ctr %016x", $realtime, key_ld_key, key_ld_ctr));
    end
  end

  // commands dropped by the hold at the confirm edge
  int drops = 0;

  always @(posedge pclk) begin
    if (rst_n && dut.u_regs.u_cmd_hold.pending_q && !dut.u_regs.u_cmd_hold.src_valid) drops++;
  end

  // APB master
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit err);
    #0.1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(posedge pclk);
    #0.1;
    penable = 1'b1;
    @(posedge pclk);
    rdata = prdata;
    err   = pslverr;
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, rdata, err);
  endtask

  task automatic wait_ready();
    logic [31:0] status;
    bit err;
    for (int i = 0; i < 200; i++) begin
      apb(1'b0, R_STATUS, 32'd0, status, err);
      if (!err && status[ST_DP_READY] && !status[ST_CMD_BUSY] && !status[ST_CFG_BUSY]) return;
    end
    check(0, "block not ready after a reset");
  endtask

  // where a reset lands against the edge of the other clock
  function automatic real offset();
    real d = 0.02 + 0.01 * $urandom_range(0, 17);
    return $urandom_range(0, 1) ? d : -d;
  endfunction

  int hits[string];

  // Assert one reset d ns off the next edge of the other clock, at which the take is due. A take
  // seen high just before the reset counts as a hit, so every round must land inside the window.
  task automatic reset_at_take(input string what, input bit dp_reset, input real d);
    real period = dp_reset ? PCLK_PERIOD : CLK_PERIOD;
    #(period + d - 0.001);
    if (dp_reset) rst_n_ext = 1'b0;
    else presetn_ext = 1'b0;
    hits[what]++;
    repeat (5 + $urandom_range(0, 3)) @(posedge pclk);
    #(0.3 + 0.1 * $urandom_range(0, 40));
    rst_n_ext   = 1'b1;
    presetn_ext = 1'b1;
  endtask

  // the next edge at which a take is enabled
  task automatic find_take(input string what, input bit in_pclk, output bit found);
    found = 0;
    for (int i = 0; i < 400 && !found; i++) begin
      if (in_pclk) @(posedge pclk);
      else @(posedge clk);
      #0.001;
      case (what)
        "command": found = dut.u_dp.cmd_take === 1'b1;
        "configuration": found = dut.u_dp.cfg_take === 1'b1;
        "channel word": found = dut.u_kex.tx_take === 1'b1;
        "channel item": found = dut.u_kex.rx_take === 1'b1;
        "read data":
        found = (dut.mgt_dp_ready && dut.mgt_cmd_req_p && dut.mgt_cmd_ack_p) === 1'b1;
        default: found = 0;
      endcase
    end
    check(found, $sformatf("no %s take found", what));
  endtask

  task automatic stage_key();
    for (int w = 0; w < 8; w++) begin
      logic [31:0] word = $urandom;
      staged_key[255-32*w-:32] = word;
      wr(R_KEY0 + 12'(4 * w), word);
    end
    staged_ctr = {$urandom, $urandom};
    wr(R_LOAD_CTR_LO, staged_ctr[31:0]);
    wr(R_LOAD_CTR_HI, staged_ctr[63:32]);
  endtask

  task automatic snapshot();
    logic [31:0] status;
    bit err;
    apb(1'b1, R_CMD, CMD_SNAPSHOT, status, err);
    check(!err, "snapshot refused");
    for (int i = 0; i < 50; i++) begin
      apb(1'b0, R_STATUS, 32'd0, status, err);
      if (!err && !status[ST_CMD_BUSY]) return;
    end
    check(0, "snapshot still busy");
  endtask

  int bank_reads = 0;

  // A bank read completing d ns off one reset alone. DP_READY clears only on the second or third
  // pclk edge after rst_n asserts, so the read is accepted on both sides of a datapath reset and
  // must return the row as it stood. A management reset before the edge refuses it.
  task automatic bank_read_at_reset(input bit dp_reset, input int step);
    string what = dp_reset ? "counter read, datapath reset" : "counter read, management reset";
    logic [11:0] addr = R_BANK[step%BANK_READS];
    real d = CLK_PERIOD / 10.0 * (-0.9 + 1.8 * step / (ROUNDS - 1));
    logic [31:0] expected;
    logic [31:0] data;
    bit err;

    snapshot();
    apb(1'b0, addr, 32'd0, expected, err);
    check(!err && expected != 0, $sformatf(
          "row %03x reads %08x (error %0d) before the reset", addr, expected, err));

    fork
      apb(1'b0, addr, 32'd0, data, err);
      begin
        @(posedge pclk);
        #(PCLK_PERIOD + d);
        if (dp_reset) rst_n_ext = 1'b0;
        else presetn_ext = 1'b0;
        hits[what]++;
      end
    join

    check(err == (!dp_reset && d < 0.0), $sformatf(
          "%s %0.3f ns off the read of row %03x: error %0d", what, d, addr, err));
    if (!err) begin
      bank_reads++;
      check(data == expected, $sformatf(
            "%s %0.3f ns off the read of row %03x: %08x, was %08x", what, d, addr, data, expected));
    end

    repeat (5) @(posedge pclk);
    rst_n_ext   = 1'b1;
    presetn_ext = 1'b1;
  endtask

  task automatic round(input int kind, input int step);
    bit found;
    real d = offset();
    wait_ready();
    wr(R_KEX_CTRL, 32'h3);
    case (kind)
      0: begin
        stage_key();
        fork
          wr(R_CMD, CMD_KEY_LOAD_SLOT1);
          find_take("command", 0, found);
        join
        if (found) reset_at_take("command", 0, d);
      end
      1: begin
        fork
          wr(R_TX_AID, $urandom);
          find_take("configuration", 0, found);
        join
        if (found) reset_at_take("configuration", 0, d);
      end
      2: begin
        find_take("channel word", 0, found);
        if (found) reset_at_take("channel word", 0, d);
      end
      3: begin
        find_take("channel item", 1, found);
        if (found) reset_at_take("channel item", 1, d);
      end
      4: begin
        wr(R_TTI_ADDR, 32'h0);
        fork
          wr(R_CMD, CMD_TTI_READ);
          find_take("read data", 1, found);
        join
        if (found) reset_at_take("read data", 1, d);
      end
      5: begin
        // A key load accepted on the pclk edge next to a management reset. Whether the load is
        // carried out or dropped, the key check above sees only whole staged keys.
        stage_key();
        fork
          wr(R_CMD, CMD_KEY_LOAD_SLOT1);
          begin
            @(posedge pclk);
            #(PCLK_PERIOD + d);
            presetn_ext = 1'b0;
            hits["accepted key load"]++;
          end
        join
        repeat (5) @(posedge pclk);
        presetn_ext = 1'b1;
      end
      7: bank_read_at_reset(1'b1, step);
      8: bank_read_at_reset(1'b0, step);
      default: begin
        // a command accepted on the pclk edge next to a datapath reset
        fork
          wr(R_CMD, CMD_SNAPSHOT);
          begin
            @(posedge pclk);
            #(PCLK_PERIOD + d);
            rst_n_ext = 1'b0;
            hits["accepted command"]++;
          end
        join
        repeat (5) @(posedge pclk);
        rst_n_ext = 1'b1;
      end
    endcase
  endtask

  initial begin
    #0.05;
    repeat (4) @(posedge pclk);
    #1.3;
    rst_n_ext   = 1'b1;
    presetn_ext = 1'b1;
    for (int r = 0; r < ROUNDS; r++) begin
      for (int kind = 0; kind < 9; kind++) round(kind, r);
    end
    wait_ready();

    foreach (hits[what]) $display("%s: %0d resets next to a take", what, hits[what]);
    check(hits.size() == 9, "a kind of take was never reached");
    foreach (hits[what]) check(hits[what] == ROUNDS, $sformatf("%s reached %0d times", what, hits[what]));
    $display("commands dropped at the confirm edge %0d", drops);
    $display("key loads %0d, checker edges: command %0d, configuration %0d, channel word %0d, read %0d, item %0d, bank %0d",
             loads, dut.u_kd_mgt_rdc_sva.cmd_edges, dut.u_kd_mgt_rdc_sva.cfg_edges,
             dut.u_kd_mgt_rdc_sva.tx_edges, dut.u_kd_mgt_rdc_sva.rd_edges,
             dut.u_kd_mgt_rdc_sva.rx_edges, dut.u_kd_mgt_rdc_sva.bank_edges);
    $display("counter reads accepted next to a reset %0d", bank_reads);
    check(bank_reads > 0 && dut.u_kd_mgt_rdc_sva.bank_edges >= bank_reads,
          "the bank checker saw fewer edges than reads");
    if (errors == 0) $display("KD-PASS tb_mgt_rdc");
    else $display("KD-FAIL tb_mgt_rdc: %0d errors", errors);
    $finish;
  end

  initial begin
    #2ms;
    $display("KD-FAIL tb_mgt_rdc: timeout");
    $finish;
  end

endmodule
