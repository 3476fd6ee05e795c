`verilator_config

// A unit bench's own top module stays a class of its own, so that compile.mk builds its test
// sequences without optimization. Inlined into the root class, the sequences of tb_lrx alone made
// a 68 MB file that the compiler had not finished after 18 minutes with optimization.
no_inline -module "tb_*"

// The GHASH multiplier of the aes bench stays a class of its own, so that it is compiled with
// optimization. Inlined into tb_aes, it was compiled without, and aes-1 ran 16 s longer.
no_inline -module "kd_ghs_mul"
