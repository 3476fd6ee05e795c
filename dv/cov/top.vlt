`verilator_config

// The top-level bench leaves the insides of the GF and S-box functions uncounted. Their branches
// turn on data bits, so counting them costs a mispredicted branch per bit in every instance on
// every cycle, several times the run time of the rest. The aes, fenc and fdec unit benches count
// these lines in full.
//
// The ranges are line numbers and nothing fails when an edit above a function moves it out of its
// range, so they must be checked whenever these files change.
coverage_off -file "rtl/sec/kd_aes_sbox.v"
coverage_off -file "rtl/sec/kd_aes_round.v" -lines 19-24
coverage_off -file "rtl/sec/kd_ghs_mul.v" -lines 49-67
coverage_off -file "rtl/include/kd_fec.vh" -lines 35-54
