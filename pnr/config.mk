# Layout of one unit on ASAP7. UNIT names the top, and the unit's size
# settings follow at the end.

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_DIR)/kd_unit.sdc

# one-port RAM macros behind the RAM wrapper
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.10

# repair every failing end, not a share of them
export TNS_END_PERCENT = 100

# Recovery and removal are left out up to placement, because the reset nets
# are unbuffered until then. They count from the clock tree on.
export PRE_FLOORPLAN_TCL = $(PNR_DIR)/data_pins_only.tcl
export PRE_MACRO_PLACE_TCL = $(PNR_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(PNR_DIR)/data_pins_only.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_DIR)/data_pins_only.tcl
export PRE_RESIZE_TCL = $(PNR_DIR)/data_pins_only.tcl
export PRE_DETAIL_PLACE_TCL = $(PNR_DIR)/data_pins_only.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_DIR)/data_pins_only.tcl
export PRE_CTS_TCL = $(PNR_DIR)/reset_release.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_DIR)/reset_release.tcl
export PRE_DETAIL_ROUTE_TCL = $(PNR_DIR)/reset_release.tcl
export PRE_FINAL_REPORT_TCL = $(PNR_DIR)/reset_release.tcl

# sign-off figures for the report check
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl

# Units with macros, or with more ports than the die edge holds at 50
# percent (kd_ohp has 2,305), get a larger die.
ifeq ($(UNIT),kd_lrx)
export CORE_UTILIZATION = 35
endif
ifeq ($(UNIT),kd_fdec)
export CORE_UTILIZATION = 35
endif
ifeq ($(UNIT),kd_kex)
export CORE_UTILIZATION = 35
endif
ifeq ($(UNIT),kd_ohp)
export CORE_UTILIZATION = 30
endif
