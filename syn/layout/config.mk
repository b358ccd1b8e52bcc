# Layout of one unit of looper-CR on IHP SG13G2. The caller sets UNIT, UNIT_NETLIST,
# LAYOUT_CORES and WORK_HOME.
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM = ihp-sg13g2
LAYOUT_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export VERILOG_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(LAYOUT_CONFIG_DIR)unit.sdc

# both corners, setup and hold repaired with margin
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.1

# floorplan
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55

export NUM_CORES = $(LAYOUT_CORES)

export POST_CTS_TCL = $(LAYOUT_CONFIG_DIR)post_cts.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_CONFIG_DIR)final_report.tcl
