// Simulation of the command crossing proof with its concurrent assertions
module tb_fv_mgt_cmd;

  `include "kd_regs.vh"

  // The periods differ by less than a factor of two and never share an edge, as in the proof.
  int           clk_half_ps = 1177;
  int           pclk_half_ps = 2003;
  int           writes = 3000;
  bit           mid_resets = 1'b0;
  int           reset_min_ns = 10;
  int           reset_max_ns = 40;

  logic         clk = 1'b0;
  logic         pclk = 1'b0;
  logic         rst_n = 1'b0;
  logic         presetn = 1'b0;
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [ 11:0] paddr = 12'd0;
  logic [ 31:0] pwdata = 32'd0;
  logic [  3:0] pstrb = 4'hf;
  logic [  3:0] key_status = 4'd0;
  int           accepted = 0;
  int           pulses = 0;

  wire          key_ld_tx;
  wire          key_ld_rx;
  wire          key_ld_slot;
  wire  [255:0] key_ld_key;
  wire  [ 63:0] key_ld_ctr;
  wire          zeroize;
  wire  [ 18:0] inj;
  wire          dm_start;
  wire          win_wr;
  wire          win_rd;
  wire          win_validate;
  wire          win_invalidate;
  wire          win_any = win_wr || win_rd || win_validate || win_invalidate;

  // the trail trace window answers in the cycle after each access
  reg           win_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_done <= 1'b0;
    end else begin
      win_done <= win_any;
    end
  end
  wire  [ 31:0] prdata;
  wire          pready;
  wire          pslverr;
  wire          irq;

  kd_mgt u_mgt (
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
      .pprot              (3'd0),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .cfg_secure         (),
      .cfg_ais_on_fail    (),
      .cfg_fec_corr_en    (),
      .cfg_prbs_gen_en    (),
      .cfg_prbs_chk_en    (),
      .cfg_lpbk_ne        (),
      .cfg_lpbk_fe        (),
      .cfg_tx_slot        (),
      .cfg_tx_aid         (),
      .cfg_rx_aid         (),
      .cfg_lof_set        (),
      .cfg_lof_clr        (),
      .cfg_lom_set        (),
      .cfg_lom_clr        (),
      .cfg_mismatch_limit (),
      .cfg_tcm_tx_mode    (),
      .cfg_tcm_rx_mode    (),
      .cfg_tcm_dm_mode    (),
      .cfg_tcm_ais_en     (),
      .cfg_tcm_bdi_en     (),
      .cfg_tcm_tim_act    (),
      .cfg_sm_tim_act     (),
      .cfg_pm_tim_act     (),
      .cfg_tim_mode       (),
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
      .inj_tti_ecc_single (inj[11]),
      .inj_tti_ecc_double (inj[12]),
      .inj_tcm_bip        (inj[18:13]),
      .dm_start           (dm_start),
      .dm_level           (),
      .win_wr             (win_wr),
      .win_rd             (win_rd),
      .win_validate       (win_validate),
      .win_invalidate     (win_invalidate),
      .win_table          (),
      .win_layer          (),
      .win_byte           (),
      .win_wdata          (),
      .win_done           (win_done),
      .win_rdata          (8'd0),
      .win_rvalid         (1'b0),
      .win_runcorr        (1'b0),
      .st_lane_lock       (20'd0),
      .st_lane_align      (1'b0),
      .st_oof             (1'b0),
      .st_lof             (1'b0),
      .st_oom             (1'b0),
      .st_lom             (1'b0),
      .st_ais             (1'b0),
      .st_lck             (1'b0),
      .st_oci             (1'b0),
      .st_sm_bdi          (1'b0),
      .st_pm_bdi          (1'b0),
      .st_tx_slot_active  (key_status[0]),
      .st_rx_slot_active  (key_status[1]),
      .st_rx_state        (2'd0),
      .st_tx_slot_ready   (2'd0),
      .st_rx_slot_ready   (2'd0),
      .st_tx_key_busy     (key_status[2]),
      .st_rx_key_busy     (key_status[3]),
      .st_tx_slot_in_use  (2'd0),
      .val_tx_ctr0        (64'd0),
      .val_tx_ctr1        (64'd0),
      .val_rx_floor0      (64'd0),
      .val_rx_floor1      (64'd0),
      .st_tcm_ltc         (6'd0),
      .st_tcm_ais         (6'd0),
      .st_tcm_lck         (6'd0),
      .st_tcm_oci         (6'd0),
      .st_tcm_iae         (6'd0),
      .st_tcm_biae        (6'd0),
      .st_tcm_bdi         (6'd0),
      .st_tcm_tsf         (6'd0),
      .st_dm_running      (6'd0),
      .st_dm_done         (6'd0),
      .st_dm_failed       (6'd0),
      .val_dm_result      (96'd0),
      .st_tti_tim         (8'd0),
      .st_tti_tx_valid    (7'd0),
      .st_tti_exp_valid   (8'd0),
      .st_tti_rx_valid    (8'd0),
      .ev_fec_corr        (8'd0),
      .ev_fec_uncorr      (4'd0),
      .ev_sm_bip          (4'd0),
      .ev_sm_bei          (4'd0),
      .ev_pm_bip          (4'd0),
      .ev_pm_bei          (4'd0),
      .ev_verd_pass       (1'b0),
      .ev_verd_mismatch   (1'b0),
      .ev_verd_replay     (1'b0),
      .ev_verd_nokey      (1'b0),
      .ev_verd_lost       (1'b0),
      .ev_tx_smf          (1'b0),
      .ev_tx_break        (1'b0),
      .ev_sof_err         (1'b0),
      .ev_mfas_err        (1'b0),
      .ev_fas_err         (1'b0),
      .ev_skew_err        (1'b0),
      .ev_lane_slip       (1'b0),
      .ev_lrx_ecc_corr    (1'b0),
      .ev_lrx_ecc_uncorr  (1'b0),
      .ev_fdec_ecc_corr   (1'b0),
      .ev_fdec_ecc_uncorr (1'b0),
      .ev_stx_ecc_corr    (1'b0),
      .ev_stx_ecc_uncorr  (1'b0),
      .ev_srx_ecc_corr    (1'b0),
      .ev_srx_ecc_uncorr  (1'b0),
      .ev_prbs_err        (100'd0),
      .ev_tcm_bip         (24'd0),
      .ev_tcm_bei         (24'd0),
      .ev_dm_done         (6'd0),
      .ev_dm_failed       (6'd0),
      .ev_tti_ecc_corr    (1'b0),
      .ev_tti_ecc_uncorr  (1'b0)
  );

  initial begin
    void'($value$plusargs("CLK_HALF_PS=%d", clk_half_ps));
    void'($value$plusargs("PCLK_HALF_PS=%d", pclk_half_ps));
    mid_resets = $test$plusargs("MID_RESETS");
    void'($value$plusargs("RESET_MIN_NS=%d", reset_min_ns));
    void'($value$plusargs("RESET_MAX_NS=%d", reset_max_ns));
    forever #(clk_half_ps * 1ps) clk = !clk;
  end

  initial begin
    #(pclk_half_ps * 1ps / 3);
    forever #(pclk_half_ps * 1ps) pclk = !pclk;
  end

  always @(posedge clk) begin
    if (rst_n && (key_ld_tx || key_ld_rx || zeroize || inj != 19'd0 || dm_start || win_any ||
                  u_mgt.mgt_snap ||
                  u_mgt.mgt_snap_clear)) begin
      pulses <= pulses + 1;
    end
  end

  // one APB write, counted when taken without an error
  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    @(posedge pclk);
    psel   <= 1'b1;
    pwrite <= 1'b1;
    paddr  <= addr;
    pwdata <= data;
    @(posedge pclk);
    penable <= 1'b1;
    @(posedge pclk);
    if (presetn && !pslverr) begin
      accepted++;
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // resets held for several cycles of the slower clock
  initial begin
    #50ns;
    if (mid_resets) begin
      forever begin
        #($urandom_range(400, 40) * 1ns);
        if ($urandom_range(1)) begin
          rst_n = 1'b0;
          #($urandom_range(reset_max_ns, reset_min_ns) * 1ns);
          rst_n = 1'b1;
        end else begin
          presetn = 1'b0;
          #($urandom_range(reset_max_ns, reset_min_ns) * 1ns);
          presetn = 1'b1;
        end
      end
    end
  end

  // commands and injections, many refused while one is in flight
  initial begin
    logic [31:0] data;
    #20ns;
    rst_n   = 1'b1;
    presetn = 1'b1;
    repeat (8) @(posedge pclk);
    for (int i = 0; i < writes; i++) begin
      key_status <= 4'($urandom);
      data = 32'd1 << $urandom_range(7);
      data[KD_CMD_KEY_DIR] = 1'($urandom);
      data[KD_CMD_KEY_SLOT] = 1'($urandom);
      if ($urandom_range(9) == 0) begin
        data = $urandom;
      end
      if ($urandom_range(1)) begin
        apb_write(KD_REG_CMD, data);
      end else begin
        apb_write(KD_REG_INJECT, 32'($urandom_range((1 << KD_INJ_W) - 1)));
      end
      repeat ($urandom_range(12)) @(posedge pclk);
    end
    repeat (40) @(posedge pclk);

    if (!mid_resets && pulses != accepted) begin
      $error("%0d commands accepted, %0d pulses", accepted, pulses);
    end
    if (pulses == 0 || pulses > accepted) begin
      $error("%0d commands accepted, %0d pulses", accepted, pulses);
    end
    $display("KD-PASS tb_fv_mgt_cmd: %0d commands accepted, %0d pulses", accepted, pulses);
    $finish;
  end

endmodule
