# Read after the makefile that Verilator writes for a coverage bench.

# A testbench's sequences become coroutines of tens of thousands of lines (over 100,000 for the
# top-level tests), which take the compiler many minutes to optimize and run only between events,
# so the bench's top module and the top-level tests are built without optimization. The
# precompiled header was built optimized and does not fit them, so they parse the headers.
cov_tb_code := $(VM_PREFIX)_$(patsubst V%,%,$(VM_PREFIX))%.o $(VM_PREFIX)_kd_tb_tests%.o

$(cov_tb_code): override OPT_FAST := -O0
$(cov_tb_code): override VK_PCH_I_FAST :=

# the runtime objects alone, built once and shared by every bench
cov_runtime: $(VK_GLOBAL_OBJS)
