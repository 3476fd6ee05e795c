// kd_ohp checks
module kd_ohp_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       smt_in_valid,
    input logic       smt_out_valid,
    input logic       smr_in_valid,
    input logic       smr_out_valid,
    input logic       pmr_in_valid,
    input logic       cli_valid,
    input logic       cli_sof,
    input logic       st_ais,
    input logic       st_lck,
    input logic       st_oci,
    input logic [3:0] ev_sm_bip,
    input logic [3:0] ev_sm_bei,
    input logic [3:0] ev_pm_bip,
    input logic [3:0] ev_pm_bei
);

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  // fixed delays, one word out for every word in
  a_smt_delay :
  assert property (@(posedge clk) disable iff (in_reset) smt_in_valid |=> smt_out_valid);

  a_smt_no_extra :
  assert property (@(posedge clk) disable iff (in_reset) !smt_in_valid |=> !smt_out_valid);

  a_smr_delay :
  assert property (@(posedge clk) disable iff (in_reset) smr_in_valid |=> smr_out_valid);

  a_smr_no_extra :
  assert property (@(posedge clk) disable iff (in_reset) !smr_in_valid |=> !smr_out_valid);

  a_cli_delay :
  assert property (@(posedge clk) disable iff (in_reset) pmr_in_valid |=> ##1 cli_valid);

  a_cli_no_extra :
  assert property (@(posedge clk) disable iff (in_reset) !pmr_in_valid |=> ##1 !cli_valid);

  a_sof_with_valid :
  assert property (@(posedge clk) disable iff (in_reset) cli_sof |-> cli_valid);

  // BIP-8 and BEI never report more than eight
  a_counts_in_range :
  assert property (@(posedge clk) disable iff (in_reset)
    ev_sm_bip <= 4'd8 && ev_sm_bei <= 4'd8 && ev_pm_bip <= 4'd8 && ev_pm_bei <= 4'd8);

  // one accepted STAT value at a time
  a_stat_exclusive :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0({st_ais, st_lck, st_oci}));

endmodule

bind kd_ohp kd_ohp_sva u_kd_ohp_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .smt_in_valid (smt_in_valid),
    .smt_out_valid(smt_out_valid),
    .smr_in_valid (smr_in_valid),
    .smr_out_valid(smr_out_valid),
    .pmr_in_valid (pmr_in_valid),
    .cli_valid    (cli_valid),
    .cli_sof      (cli_sof),
    .st_ais       (st_ais),
    .st_lck       (st_lck),
    .st_oci       (st_oci),
    .ev_sm_bip    (ev_sm_bip),
    .ev_sm_bei    (ev_sm_bei),
    .ev_pm_bip    (ev_pm_bip),
    .ev_pm_bei    (ev_pm_bei)
);
