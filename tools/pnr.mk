# Layout and equivalence of every unit (make pnr, or make pnr UNIT=name), outside CI.
# Each unit is synthesized, laid out by the stock flow and proved equal to its RTL.
# A unit passes only if every step exits 0, the report check passes and the
# equivalence run ends in a proof.

include pnr/units.mk

PNR_OUT ?= $(BUILD)/pnr
PNR_CORES ?= 3
PNR_EQ_WALL ?= 3600
PNR_LAYOUT := $(shell command -v $(PNR))
UNIT ?=

PNR_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_EQ_LIBS := $(addprefix $(PNR_LIB_DIR)/asap7sc7p5t_,SIMPLE_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib) $(PNR_LIB_DIR)/fakeram7_256x32.lib

comma := ,
empty :=
space := $(empty) $(empty)

# a YAML list of quoted words
pnr_list = [$(subst $(space),$(comma)$(space),$(foreach word,$(1),'$(word)'))]

PNR_SYN_SECTIONS := results cells area memories worst_paths estimate done

.PHONY: pnr pnr-unit
pnr:
	@mkdir -p $(PNR_OUT)
	@status=0; for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; \
	cat $(PNR_OUT)/*/result.txt 2>/dev/null | tee $(PNR_OUT)/summary.txt; \
	if [ $$status -ne 0 ]; then echo "FAIL pnr: see $(PNR_OUT)/summary.txt"; exit 1; fi; \
	echo "pnr passed: $(or $(UNIT),$(PNR_UNITS))"

# One unit: synthesis, layout, report check and equivalence. Equivalence runs
# after a failed report check as well, and the unit then fails at the end.
pnr-unit:
	@test -n "$(UNIT)" || { echo "FAIL pnr: no UNIT"; exit 1; }
	@test -n "$(PNR_LAYOUT)" || { echo "FAIL pnr: layout tool $(PNR) not found"; exit 1; }
	$(eval UNIT_OUT := $(abspath $(PNR_OUT))/$(UNIT))
	@rm -rf $(UNIT_OUT) && mkdir -p $(UNIT_OUT)/syn $(UNIT_OUT)/eq/in
	@echo "$(UNIT) FAIL (did not finish)" > $(UNIT_OUT)/result.txt
	@date +%s > $(UNIT_OUT)/start.txt
	@echo "synthesis of $(UNIT) -> $(UNIT_OUT)/syn/syn.log"
	@$(SYN) tools/pnr_syn.tcl $(abspath .) $(UNIT_OUT)/syn $(PNR_CORES) $(UNIT) $(abspath pnr/kd_unit.sdc) \
	  "$(call PNR_RESETS,$(UNIT))" > $(UNIT_OUT)/syn/syn.log 2>&1; \
	  rc=$$?; if [ $$rc -ne 0 ]; then tail -n 20 $(UNIT_OUT)/syn/syn.log; echo "FAIL synthesis of $(UNIT): exit $$rc"; exit 1; fi
	@for s in $(PNR_SYN_SECTIONS); do \
	  grep -q "^KD-SYN-SECTION $$s\$$" $(UNIT_OUT)/syn/syn.log || { echo "FAIL synthesis of $(UNIT): report section $$s missing"; exit 1; }; \
	done
	@test -s $(UNIT_OUT)/syn/$(UNIT).v || { echo "FAIL synthesis of $(UNIT): no netlist"; exit 1; }
	@test -s $(UNIT_OUT)/syn/$(UNIT).ref.v || { echo "FAIL synthesis of $(UNIT): no reference"; exit 1; }
	@grep -E '^(Note|Warning): \[(FLOW-040|FLOW-042)\]' $(UNIT_OUT)/syn/syn.log || true
	@echo "layout of $(UNIT) -> $(UNIT_OUT)/flow.log"
	@$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/config.mk) \
	  WORK_HOME=$(UNIT_OUT)/flow UNIT=$(UNIT) NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(PNR_LAYOUT) \
	  SYNTH_NETLIST_FILES=$(UNIT_OUT)/syn/$(UNIT).v finish > $(UNIT_OUT)/flow.log 2>&1; \
	  rc=$$?; if [ $$rc -ne 0 ]; then tail -n 30 $(UNIT_OUT)/flow.log; echo "FAIL layout of $(UNIT): exit $$rc"; exit 1; fi
	@echo "report check of $(UNIT)"
	@$(PYTHON) pnr/check_signoff.py $(UNIT_OUT)/flow/reports/asap7/$(UNIT)/base $(call PNR_CLOCKS,$(UNIT)) \
	  > $(UNIT_OUT)/check.txt; echo $$? > $(UNIT_OUT)/check.rc; cat $(UNIT_OUT)/check.txt
	@echo "equivalence of $(UNIT) -> $(UNIT_OUT)/eq/eq.log"
	@cp $(UNIT_OUT)/syn/$(UNIT).ref.v $(UNIT_OUT)/eq/in/ref.v
	@if [ -f $(UNIT_OUT)/syn/$(UNIT).ref.v.boxes ]; then cp $(UNIT_OUT)/syn/$(UNIT).ref.v.boxes $(UNIT_OUT)/eq/in/ref.v.boxes; \
	  else : > $(UNIT_OUT)/eq/in/ref.v.boxes; fi
	@cp $(UNIT_OUT)/flow/results/asap7/$(UNIT)/base/6_final.v $(UNIT_OUT)/eq/in/routed.v
	@cp -r $(UNIT_OUT)/syn/stages $(UNIT_OUT)/eq/in/stages
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(UNIT)'"; \
	   echo "verilog_design2_top: '$(UNIT)'"; \
	   echo "liberty_files: $(call pnr_list,$(PNR_EQ_LIBS))"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: $(call pnr_list,$(call PNR_CLOCKS,$(UNIT)))"; \
	   $(if $(word 2,$(call PNR_CLOCKS,$(UNIT))),echo "control_rule: off";) \
	   echo "hints: ['in/stages']"; \
	   echo "threads: $(PNR_CORES)"; \
	   echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	   echo "report_json: eq.json"; \
	 } > $(UNIT_OUT)/eq/job.yaml
	@cd $(UNIT_OUT)/eq && $(EQ) --config job.yaml > eq.log 2>&1; rc=$$?; tail -n 5 eq.log; \
	  elapsed=$$(( `date +%s` - `cat $(UNIT_OUT)/start.txt` )); \
	  if [ $$rc -eq 0 ]; then result=proved; else result=exit_$$rc; fi; \
	  if [ `cat $(UNIT_OUT)/check.rc` -eq 0 ]; then signoff=pass; else signoff=FAIL; fi; \
	  echo "$(UNIT) signoff=$$signoff `tr '\n' ' ' < $(UNIT_OUT)/check.txt`equivalence=$$result seconds=$$elapsed" \
	    > $(UNIT_OUT)/result.txt; \
	  if [ $$rc -ne 0 ]; then echo "FAIL equivalence of $(UNIT): exit $$rc"; exit 1; fi; \
	  if [ $$signoff != pass ]; then echo "FAIL sign-off of $(UNIT)"; exit 1; fi
	@echo "$(UNIT) passed layout and equivalence"
