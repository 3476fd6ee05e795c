// Cover points of the test plan, bound into the units

// A bind port that names no signal of its target would otherwise become an implicit net.
`default_nettype none

module kd_cov_lrx (
    input logic clk,
    input logic rst_n,
    input logic lane_align,
    input logic ev_skew_err,
    input logic ev_lane_slip,
    input logic ev_ecc_corr,
    input logic ev_ecc_uncorr,
    input logic prbs_err
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  lrx_align_gained: cover property (lane_align && !$past(lane_align));
  lrx_align_lost: cover property (!lane_align && $past(lane_align));
  lrx_skew_beyond_limit: cover property (ev_skew_err);
  lrx_lane_slip: cover property (ev_lane_slip);
  lrx_ecc_single: cover property (ev_ecc_corr);
  lrx_ecc_double: cover property (ev_ecc_uncorr);
  lrx_prbs_error: cover property (prbs_err);
endmodule

// The lane distances of a lock check sit in an unpacked array inside kd_lrx_lock, so this checker
// is bound there and takes the array by name.
module kd_cov_lrx_lock #(
    parameter LANES = 20,
    parameter DIST_W = 11,
    parameter SKEW_LIMIT = 120
) (
    input logic clk,
    input logic rst_n,
    input logic at_commit,
    input logic [DIST_W:0] arb_dist[0:LANES-1],
    input logic [LANES-1:0] lane_firm,
    input logic [LANES-1:0] others,
    input logic [LANES-1:0] window_bad,
    input logic accept
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a firm lane exactly at the limit from the lane being committed, the far bit clear
  logic [LANES-1:0] at_limit;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      at_limit[lane] = !arb_dist[lane][DIST_W] &&
          ($signed(arb_dist[lane][DIST_W-1:0]) == SKEW_LIMIT ||
           $signed(arb_dist[lane][DIST_W-1:0]) == -SKEW_LIMIT);
    end
  end

  lrx_skew_at_limit: cover property (at_commit && accept && window_bad == '0 &&
                                     (at_limit & lane_firm & others) != '0);
endmodule

module kd_cov_frm (
    input logic clk,
    input logic rst_n,
    input logic oof,
    input logic lof,
    input logic oom,
    input logic lom,
    input logic ev_sof_err,
    input logic ev_mfas_err,
    input logic ev_fas_err
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  frm_oof: cover property (oof && !$past(oof));
  frm_oof_cleared: cover property (!oof && $past(oof));
  frm_lof: cover property (lof && !$past(lof));
  frm_lof_cleared: cover property (!lof && $past(lof));
  frm_oom: cover property (oom && !$past(oom));
  frm_lom: cover property (lom && !$past(lom));
  frm_sof_error: cover property (ev_sof_err);
  frm_mfas_error: cover property (ev_mfas_err);
  frm_fas_error: cover property (ev_fas_err);
endmodule

module kd_cov_fdec (
    input logic clk,
    input logic rst_n,
    input logic [7:0] ev_corr_sym,
    input logic cw_eight,
    input logic [3:0] ev_uncorr_cw,
    input logic ev_ecc_corr,
    input logic ev_ecc_uncorr
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  fdec_corrected: cover property (ev_corr_sym != 0);
  fdec_eight_symbols: cover property (cw_eight);
  fdec_uncorrectable: cover property (ev_uncorr_cw != 0);
  fdec_ecc_single: cover property (ev_ecc_corr);
  fdec_ecc_double: cover property (ev_ecc_uncorr);
endmodule

module kd_cov_sec_tx (
    input logic clk,
    input logic rst_n,
    input logic slot_active,
    input logic ev_smf,
    input logic ev_break,
    input logic inj_tag
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  tx_smf: cover property (ev_smf);
  tx_break: cover property (ev_break);
  tx_key_switch: cover property (slot_active != $past(slot_active));
  tx_tag_injected: cover property (inj_tag);
endmodule

module kd_cov_sec_rx (
    input logic clk,
    input logic rst_n,
    input logic slot_active,
    input logic ais_req,
    input logic ev_pass,
    input logic ev_mismatch,
    input logic ev_replay,
    input logic ev_nokey,
    input logic ev_lost
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  verdict_pass: cover property (ev_pass);
  verdict_mismatch: cover property (ev_mismatch);
  verdict_replay: cover property (ev_replay);
  verdict_nokey: cover property (ev_nokey);
  verdict_lost: cover property (ev_lost);
  rx_key_switch: cover property (slot_active != $past(slot_active));
  rx_ais_request: cover property (ais_req && !$past(ais_req));
endmodule

module kd_cov_ohp (
    input logic clk,
    input logic rst_n,
    input logic pmr_ais_req,
    input logic lof,
    input logic st_ais,
    input logic st_lck,
    input logic st_oci,
    input logic st_sm_bdi,
    input logic [3:0] ev_sm_bip,
    input logic [3:0] ev_pm_bip,
    input logic [3:0] ev_sm_bei
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  ohp_ais_inserted_on_fail: cover property (pmr_ais_req);
  ohp_ais_inserted_on_lof: cover property (lof);
  ohp_ais_detected: cover property (st_ais && !$past(st_ais));
  ohp_lck_detected: cover property (st_lck && !$past(st_lck));
  ohp_oci_detected: cover property (st_oci && !$past(st_oci));
  ohp_sm_bdi: cover property (st_sm_bdi);
  ohp_sm_bip_error: cover property (ev_sm_bip != 0);
  ohp_pm_bip_error: cover property (ev_pm_bip != 0);
  ohp_sm_bei: cover property (ev_sm_bei != 0);
endmodule

module kd_cov_tcm_tx (
    input logic clk,
    input logic rst_n,
    input logic field_word,
    input logic [5:0] source
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  tcm_tx_source: cover property (field_word && source != '0);
  tcm_tx_transparent: cover property (field_word && source != '0 && ~source != '0);
endmodule

module kd_cov_tcm_rx (
    input logic clk,
    input logic rst_n,
    input logic rec_valid,
    input logic rec_qualified,
    input logic [11:0] rec_mode
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // mode 3 is reserved and acts as transparent
  logic [5:0] monitor, sink, transparent;
  always_comb begin
    for (int level = 0; level < 6; level++) begin
      monitor[level] = rec_mode[2*level+:2] == 2'd1;
      sink[level] = rec_mode[2*level+:2] == 2'd2;
      transparent[level] = !monitor[level] && !sink[level];
    end
  end

  wire frame = rec_valid && rec_qualified;

  tcm_rx_transparent: cover property (frame && transparent != '0 && (monitor | sink) != '0);
  tcm_rx_monitor: cover property (frame && monitor != '0);
  tcm_rx_sink: cover property (frame && sink != '0);
endmodule

module kd_cov_tcm_level (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic tim,
    input logic tim_act,
    input logic line_fail,
    input logic st_ltc,
    input logic st_ais,
    input logic st_lck,
    input logic st_oci,
    input logic st_iae,
    input logic st_biae,
    input logic st_bdi,
    input logic st_tsf
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire maintenance = st_ltc || st_ais || st_lck || st_oci;

  tcm_ltc: cover property (st_ltc && !$past(st_ltc));
  tcm_ais: cover property (st_ais && !$past(st_ais));
  tcm_lck: cover property (st_lck && !$past(st_lck));
  tcm_oci: cover property (st_oci && !$past(st_oci));
  tcm_iae: cover property (st_iae && !$past(st_iae));
  tcm_biae: cover property (st_biae && !$past(st_biae));
  tcm_bdi: cover property (st_bdi && !$past(st_bdi));
  tcm_tsf: cover property (st_tsf && !$past(st_tsf));
  tcm_tim: cover property (active && tim_act && tim && !$past(tim));
  tcm_tsf_tim_alone: cover property (st_tsf && !$past(st_tsf) &&
                                     $past(active && tim && tim_act && !maintenance && !line_fail));
endmodule

module kd_cov_tcm_dm (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic accept,
    input logic running,
    input logic finish,
    input logic frame_fail,
    input logic line_fail,
    input logic mode_fail,
    input logic limit_fail
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  tcm_dm_done: cover property (finish);
  tcm_dm_failed_unqualified: cover property (running && frame_fail && !line_fail && !mode_fail &&
                                              !limit_fail);
  tcm_dm_failed_line: cover property (running && line_fail);
  tcm_dm_failed_limit: cover property (running && limit_fail);
  tcm_dm_failed_mode: cover property (running && mode_fail);
  tcm_dm_refused: cover property (start && !accept);
endmodule

// A window command is followed from its pulse to its done. The RAM words that the sequencer
// reads or writes for the fetches and received bytes while the command waits are marked, so a
// window access to a marked word met the sequencer on that word.
module kd_cov_tti #(
    parameter ADDR_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic win_wr,
    input logic win_rd,
    input logic win_validate,
    input logic win_invalidate,
    input logic win_done,
    input logic win_rvalid,
    input logic win_runcorr,
    input logic [7:0] tim,
    input logic grant_fetch,
    input logic grant_rx,
    input logic grant_win,
    input logic [ADDR_W-1:0] op_addr
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic open_rd, open_wr, open_validate, open_invalidate;
  logic [2**ADDR_W-1:0] met;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_rd <= 1'b0;
      open_wr <= 1'b0;
      open_validate <= 1'b0;
      open_invalidate <= 1'b0;
      met <= '0;
    end else if (win_wr || win_rd || win_validate || win_invalidate) begin
      open_rd <= win_rd;
      open_wr <= win_wr;
      open_validate <= win_validate;
      open_invalidate <= win_invalidate;
      met <= '0;
    end else begin
      if (win_done) begin
        open_rd <= 1'b0;
        open_wr <= 1'b0;
        open_validate <= 1'b0;
        open_invalidate <= 1'b0;
      end
      if ((open_rd || open_wr) && (grant_fetch || grant_rx)) met[op_addr] <= 1'b1;
    end
  end

  tti_win_write: cover property (win_done && open_wr);
  tti_win_read: cover property (win_done && open_rd && win_rvalid && !win_runcorr);
  tti_win_validate: cover property (win_done && open_validate);
  tti_win_invalidate: cover property (win_done && open_invalidate);
  tti_win_read_not_valid: cover property (win_done && open_rd && !win_rvalid);
  tti_win_uncorrectable: cover property (win_done && open_rd && win_runcorr);
  tti_win_meets_sequencer: cover property (grant_win && (open_rd || open_wr) && met[op_addr]);
  tti_tim: cover property ((tim & ~$past(tim)) != '0);
endmodule

// Channel events at the ports of the submodules, counted as kd_kex counts them
module kd_cov_kex (
    input logic clk,
    input logic rst_n,
    input logic [11:0] tx_states,
    input logic [11:0] rx_states,
    input logic [2:0] tx_committed,
    input logic line_tx_take,
    input logic [31:0] line_tx_word,
    input logic line_tx_underrun,
    input logic ev_fcs,
    input logic ev_len,
    input logic ev_filter_replay,
    input logic ev_tag,
    input logic ev_overrun,
    input logic ev_abort,
    input logic ev_rx_ecc,
    input logic [2:0] ev_rx_key,
    input logic ev_deframer_key,
    input logic [1:0] ev_tx_ecc,
    input logic [2:0] ev_tx_lost,
    input logic tx_ev_corr,
    input logic tx_ev_uncorr,
    input logic rx_ev_corr,
    input logic rx_ev_uncorr,
    input logic key_ld_tx,
    input logic key_ld_rx,
    input logic key_ld_refuse,
    input logic job_busy
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one bit per slot for each transition, from the state fields a cycle apart
  logic [11:0] tx_before;
  logic [11:0] rx_before;
  logic [3:0] tx_move[6];
  logic [3:0] rx_move[7];

  always_ff @(posedge clk) begin
    tx_before <= tx_states;
    rx_before <= rx_states;
  end

  function automatic logic moved(logic [11:0] was, logic [11:0] now, int slot, logic [2:0] from,
                                 logic [2:0] to);
    return was[3*slot+:3] == from && now[3*slot+:3] == to;
  endfunction

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      tx_move[0][slot] = moved(tx_before, tx_states, slot, 3'd0, 3'd1);
      tx_move[1][slot] = moved(tx_before, tx_states, slot, 3'd1, 3'd2);
      tx_move[2][slot] = moved(tx_before, tx_states, slot, 3'd2, 3'd3);
      tx_move[3][slot] = moved(tx_before, tx_states, slot, 3'd2, 3'd0);
      tx_move[4][slot] = moved(tx_before, tx_states, slot, 3'd3, 3'd4);
      tx_move[5][slot] = moved(tx_before, tx_states, slot, 3'd4, 3'd0);
      rx_move[0][slot] = moved(rx_before, rx_states, slot, 3'd0, 3'd1);
      rx_move[1][slot] = moved(rx_before, rx_states, slot, 3'd1, 3'd2);
      rx_move[2][slot] = moved(rx_before, rx_states, slot, 3'd1, 3'd0);
      rx_move[3][slot] = moved(rx_before, rx_states, slot, 3'd2, 3'd3);
      rx_move[4][slot] = moved(rx_before, rx_states, slot, 3'd2, 3'd0);
      rx_move[5][slot] = moved(rx_before, rx_states, slot, 3'd3, 3'd4);
      rx_move[6][slot] = moved(rx_before, rx_states, slot, 3'd4, 3'd0);
    end
  end

  // drop causes
  kex_drop_fcs: cover property (ev_fcs);
  kex_drop_len: cover property (ev_len);
  kex_drop_replay: cover property (ev_filter_replay);
  kex_drop_tag: cover property (ev_tag);
  kex_drop_overrun: cover property (ev_overrun);
  kex_drop_abort: cover property (ev_abort);
  kex_drop_rx_ecc: cover property (ev_rx_ecc);
  kex_drop_key_slot: cover property (ev_rx_key != 0);
  kex_drop_key_deframer: cover property (ev_deframer_key);
  kex_drop_tx_ecc: cover property (ev_tx_ecc != 0);
  kex_tx_lost: cover property (ev_tx_lost != 0);

  // slot transitions
  kex_tx_free_fill: cover property (tx_move[0] != 0);
  kex_tx_fill_queued: cover property (tx_move[1] != 0);
  kex_tx_queued_ready: cover property (tx_move[2] != 0);
  kex_tx_queued_free: cover property (tx_move[3] != 0);
  kex_tx_ready_wire: cover property (tx_move[4] != 0);
  kex_tx_wire_free: cover property (tx_move[5] != 0);
  kex_rx_free_store: cover property (rx_move[0] != 0);
  kex_rx_store_queued: cover property (rx_move[1] != 0);
  kex_rx_store_free: cover property (rx_move[2] != 0);
  kex_rx_queued_ready: cover property (rx_move[3] != 0);
  kex_rx_queued_free: cover property (rx_move[4] != 0);
  kex_rx_ready_read: cover property (rx_move[5] != 0);
  kex_rx_read_free: cover property (rx_move[6] != 0);

  // every slot committed while the line takes message bytes
  kex_tx_queue_full: cover property (tx_committed == 3'd4 && line_tx_take &&
                                     line_tx_word != 32'h7E7E_7E7E);
  kex_underrun: cover property (line_tx_underrun);

  kex_ecc_single_tx: cover property (tx_ev_corr);
  kex_ecc_double_tx: cover property (tx_ev_uncorr);
  kex_ecc_single_rx: cover property (rx_ev_corr);
  kex_ecc_double_rx: cover property (rx_ev_uncorr);

  kex_tx_load_during_job: cover property (key_ld_tx && !key_ld_refuse && job_busy);
  kex_rx_load_during_job: cover property (key_ld_rx && job_busy);
endmodule

// Refused accesses of the register window, one point per cause in the register map
module kd_cov_kex_regs (
    input logic clk,
    input logic rst_n,
    input logic reg_req,
    input logic reg_write,
    input logic reg_err,
    input logic strb_ok,
    input logic sel_send,
    input logic sel_tx_data,
    input logic sel_rx_data,
    input logic sel_cmd,
    input logic cmd_release,
    input logic cmd_zeroize,
    input logic fill_valid,
    input logic zero_busy,
    input logic [8:0] len_field,
    input logic [8:0] fill_bytes,
    input logic [6:0] fill_words,
    input logic tx_key_valid,
    input logic tx_key_busy,
    input logic [63:0] tx_seq,
    input logic rd_valid
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic send;
  logic data;
  assign send = reg_req && reg_write && sel_send && reg_err;
  assign data = reg_req && reg_write && sel_tx_data && reg_err;

  kex_refused_send_no_fill: cover property (send && !fill_valid);
  kex_refused_send_length: cover property (send && fill_valid &&
                                           (len_field == 0 || len_field > 9'd256));
  kex_refused_send_unwritten: cover property (send && fill_valid && len_field != 0 &&
                                              len_field <= 9'd256 && len_field > fill_bytes);
  kex_refused_send_no_key: cover property (send && !tx_key_valid && !tx_key_busy);
  kex_refused_send_key_busy: cover property (send && tx_key_busy);
  kex_refused_send_zeroize: cover property (send && zero_busy);
  kex_refused_send_exhausted: cover property (send && &tx_seq);
  kex_refused_data_no_fill: cover property (data && !fill_valid);
  kex_refused_data_full: cover property (data && fill_valid && fill_words == 7'd64);
  kex_refused_data_strobe: cover property (data && !strb_ok);
  kex_refused_rx_data: cover property (reg_req && !reg_write && sel_rx_data && !rd_valid);
  kex_refused_release: cover property (reg_req && reg_write && sel_cmd && cmd_release && !rd_valid);
  kex_refused_cmd_empty: cover property (reg_req && reg_write && sel_cmd && !cmd_release &&
                                         !cmd_zeroize);
endmodule

// A transmit channel key load refused for the channel's own reasons, which kd_kex signals and the
// command register turns into pslverr
module kd_cov_kex_load (
    input logic clk,
    input logic rst_n,
    input logic chan_write,
    input logic refuse
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  kex_key_load_refused: cover property (chan_write && refuse);
endmodule

// A zeroize that stops the engine, by the kind of the job it stops
module kd_cov_kex_eng (
    input logic clk,
    input logic rst_n,
    input logic stop,
    input logic busy,
    input logic [1:0] kind
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  kex_zeroize_tx_job: cover property (stop && busy && kind == 2'd0);
  kex_zeroize_rx_job: cover property (stop && busy && kind == 2'd1);
  kex_zeroize_hkey_job: cover property (stop && busy && kind == 2'd2);
endmodule

// A data read that takes its word in the cycle the prefetch brings it from the RAM, which is the
// fastest that APB reads can follow each other
module kd_cov_kex_port (
    input logic clk,
    input logic rst_n,
    input logic rxd_acc,
    input logic pf_ready,
    input logic pf_arrive
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  kex_prefetch_full_rate: cover property (rxd_acc && !pf_ready && pf_arrive);
endmodule

bind kd_lrx kd_cov_lrx u_cov_lrx (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_align   (lane_align),
    .ev_skew_err  (ev_skew_err),
    .ev_lane_slip (ev_lane_slip),
    .ev_ecc_corr  (ev_ecc_corr),
    .ev_ecc_uncorr(ev_ecc_uncorr),
    .prbs_err     (|ev_prbs_err)
);

bind kd_lrx_lock kd_cov_lrx_lock #(
    .LANES     (LANES),
    .DIST_W    (LRX_DIST_W),
    .SKEW_LIMIT(KD_SKEW_MAX)
) u_cov_lrx_lock (
    .clk       (clk),
    .rst_n     (rst_n),
    .at_commit (arb_state == ST_COMMIT),
    .arb_dist  (arb_dist),
    .lane_firm (lane_firm),
    .others    (others),
    .window_bad(arb_window_bad),
    .accept    (accept)
);

bind kd_frm kd_cov_frm u_cov_frm (
    .clk        (clk),
    .rst_n      (rst_n),
    .oof        (oof),
    .lof        (lof),
    .oom        (oom),
    .lom        (lom),
    .ev_sof_err (ev_sof_err),
    .ev_mfas_err(ev_mfas_err),
    .ev_fas_err (ev_fas_err)
);

// A word carries only 2 or 3 symbols of each codeword, so the eight-symbol point watches the
// decision on a codeword, which is correctable with a register length of 8.
bind kd_fdec kd_cov_fdec u_cov_fdec (
    .clk          (clk),
    .rst_n        (rst_n),
    .ev_corr_sym  (ev_corr_sym),
    .cw_eight     (dec_en && dec_good && dec_len == 6'd8),
    .ev_uncorr_cw (ev_uncorr_cw),
    .ev_ecc_corr  (ev_ecc_corr),
    .ev_ecc_uncorr(ev_ecc_uncorr)
);

bind kd_sec_tx kd_cov_sec_tx u_cov_sec_tx (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_active(slot_active),
    .ev_smf     (ev_smf),
    .ev_break   (ev_break),
    .inj_tag    (inj_tag)
);

bind kd_sec_rx kd_cov_sec_rx u_cov_sec_rx (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_active(slot_active),
    .ais_req    (ais_req),
    .ev_pass    (ev_pass),
    .ev_mismatch(ev_mismatch),
    .ev_replay  (ev_replay),
    .ev_nokey   (ev_nokey),
    .ev_lost    (ev_lost)
);

bind kd_ohp kd_cov_ohp u_cov_ohp (
    .clk        (clk),
    .rst_n      (rst_n),
    .pmr_ais_req(pmr_ais_req),
    .lof        (lof),
    .st_ais     (st_ais),
    .st_lck     (st_lck),
    .st_oci     (st_oci),
    .st_sm_bdi  (st_sm_bdi),
    .ev_sm_bip  (ev_sm_bip),
    .ev_pm_bip  (ev_pm_bip),
    .ev_sm_bei  (ev_sm_bei)
);

// word 102 in the insertion stage, with the modes its frame took at word 0
bind kd_tcm_tx kd_cov_tcm_tx u_cov_tcm_tx (
    .clk       (clk),
    .rst_n     (rst_n),
    .field_word(valid_s1 && word_a_s1),
    .source    (source_s1)
);

bind kd_tcm_rx kd_cov_tcm_rx u_cov_tcm_rx (
    .clk          (clk),
    .rst_n        (rst_n),
    .rec_valid    (rec_valid),
    .rec_qualified(rec_qualified),
    .rec_mode     (rec_mode)
);

bind kd_tcm_lvl_rx kd_cov_tcm_level u_cov_tcm_level (
    .clk      (clk),
    .rst_n    (rst_n),
    .active   (active),
    .tim      (tim),
    .tim_act  (tim_act),
    .line_fail(lof || lom || !lane_align),
    .st_ltc   (st_ltc),
    .st_ais   (st_ais),
    .st_lck   (st_lck),
    .st_oci   (st_oci),
    .st_iae   (st_iae),
    .st_biae  (st_biae),
    .st_bdi   (st_bdi),
    .st_tsf   (st_tsf)
);

bind kd_tcm_dm kd_cov_tcm_dm u_cov_tcm_dm (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .accept    (accept),
    .running   (running),
    .finish    (finish),
    .frame_fail(frame_fail),
    .line_fail (line_fail),
    .mode_fail (mode_fail),
    .limit_fail(limit_fail)
);

bind kd_tti kd_cov_tti #(
    .ADDR_W(KD_TTI_ADDR_W)
) u_cov_tti (
    .clk           (clk),
    .rst_n         (rst_n),
    .win_wr        (win_wr),
    .win_rd        (win_rd),
    .win_validate  (win_validate),
    .win_invalidate(win_invalidate),
    .win_done      (win_done),
    .win_rvalid    (win_rvalid),
    .win_runcorr   (win_runcorr),
    .tim           (tim),
    .grant_fetch   (grant_fetch),
    .grant_rx      (grant_rx),
    .grant_win     (grant_win),
    .op_addr       (op_addr)
);

bind kd_kex kd_cov_kex u_cov_kex (
    .clk             (pclk),
    .rst_n           (presetn),
    .tx_states       (tx_states),
    .rx_states       (rx_states),
    .tx_committed    (tx_committed),
    .line_tx_take    (line_tx_take),
    .line_tx_word    (line_tx_word),
    .line_tx_underrun(line_tx_underrun),
    .ev_fcs          (rxf_ev_fcs),
    .ev_len          (rxf_ev_len),
    .ev_filter_replay(rxf_ev_replay),
    .ev_tag          (ev_tag),
    .ev_overrun      (rxf_ev_overrun),
    .ev_abort        (rxf_ev_abort),
    .ev_rx_ecc       (ev_rx_ecc),
    .ev_rx_key       (ev_rx_key),
    .ev_deframer_key (rxf_ev_key),
    .ev_tx_ecc       (ev_tx_ecc),
    .ev_tx_lost      (ev_tx_lost),
    .tx_ev_corr      (tx_ev_corr),
    .tx_ev_uncorr    (tx_ev_uncorr),
    .rx_ev_corr      (rx_ev_corr),
    .rx_ev_uncorr    (rx_ev_uncorr),
    .key_ld_tx       (key_ld_tx),
    .key_ld_rx       (key_ld_rx),
    .key_ld_refuse   (key_ld_refuse),
    .job_busy        (job_busy)
);

bind kd_kex_regs kd_cov_kex_regs u_cov_kex_regs (
    .clk         (clk),
    .rst_n       (rst_n),
    .reg_req     (reg_req),
    .reg_write   (reg_write),
    .reg_err     (reg_err),
    .strb_ok     (strb_ok),
    .sel_send    (sel_send),
    .sel_tx_data (sel_tx_data),
    .sel_rx_data (sel_rx_data),
    .sel_cmd     (sel_cmd),
    .cmd_release (cmd_release),
    .cmd_zeroize (cmd_zeroize),
    .fill_valid  (fill_valid),
    .zero_busy   (zero_busy),
    .len_field   (len_field),
    .fill_bytes  (fill_bytes),
    .fill_words  (fill_words),
    .tx_key_valid(tx_key_valid),
    .tx_key_busy (tx_key_busy),
    .tx_seq      (tx_seq),
    .rd_valid    (rd_valid)
);

bind kd_kex_eng kd_cov_kex_eng u_cov_kex_eng (
    .clk  (pclk),
    .rst_n(presetn),
    .stop (stop),
    .busy (job_busy),
    .kind (eng_kind)
);

bind kd_kex_port kd_cov_kex_port u_cov_kex_port (
    .clk      (clk),
    .rst_n    (rst_n),
    .rxd_acc  (rxd_acc),
    .pf_ready (pf_ready),
    .pf_arrive(pf_arrive)
);

bind kd_mgt_regs kd_cov_kex_load u_cov_kex_load (
    .clk       (pclk),
    .rst_n     (presetn),
    .chan_write(access && pwrite && sel_cmd && cmd_chan && cmd_one_hot && !cmd_dir_rx),
    .refuse    (kex_key_ld_refuse)
);

`default_nettype wire
