# OpenROAD flow configuration for one unit of hfh_top on ASAP7
HFH_UNIT ?= hfh_tx_scheduler
HFH_BUILD ?= default

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = $(HFH_UNIT)
export DESIGN_NICKNAME = $(HFH_UNIT)
export SDC_FILE = $(HFH_ROOT)/syn/pnr/$(HFH_UNIT).sdc

# UNIT PARAMETERS
# Units take their default parameters, which are the ones hfh_top uses.
export VERILOG_TOP_PARAMS =
export SYNTH_KEEP_MODULES =

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5

# UNIT SETTINGS
# The dummy clock loads of CTS could not be legalized between the packetizer's
# macros, so they are left out there.
ifeq ($(HFH_UNIT),hfh_ul_packetizer)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
endif

# REPORTS
export POST_FINAL_REPORT_TCL = $(HFH_ROOT)/syn/pnr/corner_report.tcl
