# Read after the makefile that Verilator writes for a coverage bench.

# A testbench's sequences become coroutines of tens of thousands of lines (over 100,000 for the
# top-level tests), which take the compiler many minutes to optimize and run only between events,
# so the bench's top module and the top-level tests are built without optimization. The optimized
# precompiled header does not fit them, so they take the one of the cold code, which is built
# without optimization too. Parsing the headers instead took twice the CPU time per file.
cov_tb_code := $(VM_PREFIX)_$(patsubst V%,%,$(VM_PREFIX))%.o $(VM_PREFIX)_kd_tb_tests%.o

$(cov_tb_code): override OPT_FAST := -O0
$(cov_tb_code): override VK_PCH_I_FAST := $(VK_PCH_I_SLOW)

# A rule with a pattern for its target and no recipe adds no prerequisite, so the objects are named
# here. Without this they can start before the header exists, and with one job they always do.
$(filter $(cov_tb_code),$(VK_OBJS_FAST)): $(VK_PCH_H).slow.gch

# the runtime objects alone, built once and shared by every bench
cov_runtime: $(VK_GLOBAL_OBJS)
