// Cover points of the test plan, bound into the units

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
