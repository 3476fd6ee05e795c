`verilator_config

// A unit bench's own top module stays a class of its own, so that compile.mk builds its test
// sequences without optimization. Inlined into the root class, the sequences of tb_lrx alone made
// a 68 MB file that the compiler had not finished after 18 minutes with optimization.
no_inline -module "tb_*"
