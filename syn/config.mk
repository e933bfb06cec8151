# Layout of the slice at the layout size (256 sets, 16 MSHRs, every feature in) in ASAP7

CRL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
include $(CRL_ROOT)/syn/asap7.mk

export PLATFORM = asap7
export DESIGN_NAME = crl_llc_slice
export DESIGN_NICKNAME = crl_llc_slice

# The netlist comes from the project's synthesis, not from the flow's
export SYNTH_NETLIST_FILES ?= $(CRL_ROOT)/build/syn/small/crl_llc_slice.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(CRL_ROOT)/syn/crl_llc_slice.sdc

# RAM macros
export ADDITIONAL_LEFS = $(ASAP7_MACRO_LEFS)
export ADDITIONAL_LIBS = $(ASAP7_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for the steps, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan. The macros take about three quarters of the synthesized area. With the two hooks
# below, 45% and a density of 0.60 route with no DRC violation and keep over 500 ps of setup
# margin (make pnr). A larger core (35%, density 0.45, 4 um halo), tried before the hooks, left
# fewer faults than this floorplan did then but lost setup margin and missed hold.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.60

# The reset has no buffer tree before placement, so its false path goes from placement on
CRL_RESET_HOOK := $(CRL_ROOT)/syn/reset_timed.tcl
export PRE_GLOBAL_PLACE_TCL = $(CRL_RESET_HOOK)
export PRE_RESIZE_TCL = $(CRL_RESET_HOOK)
export PRE_DETAIL_PLACE_TCL = $(CRL_RESET_HOOK)
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(CRL_RESET_HOOK)
export PRE_CTS_TCL = $(CRL_RESET_HOOK)

# Macro pins are reached on M4 from outside, with no via dropped from M5 next to the rails
export POST_MACRO_PLACE_TCL = $(CRL_ROOT)/syn/macro_pin_blockage.tcl

# Hold is repaired to 20 ps rather than to 0, because the last run at a margin of 0 ended with
# -3 ps of hold slack at the slow corner once detailed routing had moved the wires
export HOLD_SLACK_MARGIN = 20

# The port delays count from the clock tree once it is built, and the step's repair follows
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(CRL_ROOT)/syn/io_latency.tcl

# Timing of each corner for the results table
export POST_FINAL_REPORT_TCL = $(CRL_ROOT)/syn/corner_report.tcl
