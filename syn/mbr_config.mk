# Layout of the memory-bandwidth regulator in ASAP7

CRL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
include $(CRL_ROOT)/syn/asap7.mk

export PLATFORM = asap7
export DESIGN_NAME = crl_mbr
export DESIGN_NICKNAME = crl_mbr

# The netlist comes from the project's synthesis, not from the flow's
export SYNTH_NETLIST_FILES ?= $(CRL_ROOT)/build/syn/mbr/crl_mbr.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(CRL_ROOT)/syn/crl_mbr.sdc

# Beat RAM macros
export ADDITIONAL_LEFS = $(ASAP7_MACRO_LEFS)
export ADDITIONAL_LIBS = $(ASAP7_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for the steps, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan. Standard cells take about seven eighths of the synthesized area, and the nine
# beat RAM macros the rest.
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.65

# The same hooks as the slice
CRL_RESET_HOOK := $(CRL_ROOT)/syn/reset_timed.tcl
export PRE_GLOBAL_PLACE_TCL = $(CRL_RESET_HOOK)
export PRE_RESIZE_TCL = $(CRL_RESET_HOOK)
export PRE_DETAIL_PLACE_TCL = $(CRL_RESET_HOOK)
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(CRL_RESET_HOOK)
export PRE_CTS_TCL = $(CRL_RESET_HOOK)
export POST_MACRO_PLACE_TCL = $(CRL_ROOT)/syn/macro_pin_blockage.tcl
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(CRL_ROOT)/syn/io_latency.tcl
export POST_FINAL_REPORT_TCL = $(CRL_ROOT)/syn/corner_report.tcl
