# Gate-level run of the synthesized netlist (make gl), outside CI

GL_OUT := $(BUILD)/gl
GL_NETLIST := $(SYN_OUT)/kd_otne.v
GL_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS := $(sort $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*_RVT_*.v))
GL_THREADS ?= 2
GL_SEED := 2
GL_ARGS := +TEST=clean +FRAMES=32 +SMFS=2 +TCM_TRACE +KEX_MSG +PROGRESS=2000
GL_MACRO_MODELS := $(shell grep '^dv/ram/' dv/gl/tb_gl.f)

.PHONY: gl gl-loops gl-rtl

# The netlist is rebuilt whenever the RTL, the constraints or the script change.
$(GL_NETLIST): $(RTL_SOURCES) $(shell find rtl -name '*.f') syn/kd_otne.sdc tools/syn.tcl tools/syn_read.tcl
	$(MAKE) synth || { rm -f $@; exit 1; }

# A zero-delay loop would stall the run in one time step, so the netlist is
# searched for loops through gates, latches and asynchronous pins first.
gl-loops: $(GL_NETLIST)
	@test -n "$(GL_CELLS)" || { echo "FAIL gl: no ASAP7 cell models in $(GL_CELL_DIR)"; exit 1; }
	@mkdir -p $(GL_OUT)
	@$(PYTHON) dv/gl/netlist_loops.py $(GL_NETLIST) $(GL_CELLS) $(addprefix --macro ,$(GL_MACRO_MODELS)) \
	  > $(GL_OUT)/loops.log 2>&1; rc=$$?; head -n 40 $(GL_OUT)/loops.log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^KD-PASS' $(GL_OUT)/loops.log; then echo "FAIL gl-loops"; exit 1; fi

gl: model-lib gl-loops
	@rm -f $(GL_OUT)/clean.log
	$(call kd_sim,dv/gl/tb_gl.f,tb_otne,$(GL_SEED),$(GL_ARGS) $(SIM_GL_FLAGS) $(call kd_sim_threads,$(GL_THREADS)) $(GL_NETLIST) $(GL_CELLS),$(GL_OUT)/clean.log)
	@grep -Eq '^KD-KNOWN control outputs checked on [1-9][0-9]* clk and [1-9][0-9]* pclk cycles, 0 unknown$$' $(GL_OUT)/clean.log || \
	  { echo "FAIL gl: control outputs not shown known after reset"; exit 1; }
	@grep -Eq '^KD-TCM-TRACE [1-9][0-9]* and [1-9][0-9]* trace bytes checked' $(GL_OUT)/clean.log || \
	  { echo "FAIL gl: the TCM and trail trace checks did not run"; exit 1; }
	@for way in 'A to B' 'B to A'; do \
	  grep -Eq "^KD-KEX $$way: [1-9][0-9]* messages sent, [1-9][0-9]* delivered" $(GL_OUT)/clean.log || \
	  { echo "FAIL gl: no channel message delivered $$way"; exit 1; }; done
	@grep -E '^KD-(KNOWN|TCM-TRACE|KEX)' $(GL_OUT)/clean.log
	@echo "gate-level run passed: $(GL_OUT)/clean.log"

# The same test on the RTL, outside make test. Its trail trace tables start from the seed as in the
# other RTL runs that load them.
gl-rtl: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,$(GL_SEED),$(GL_ARGS) dv/tb/kd_tb_ram_preload.sv,$(GL_OUT)/rtl.log)
