# Simulator options of the top-level testbench

# Parameter of the simulation top: $(call SIM_PARAM,NAME,VALUE)
SIM_PARAM = -G$(1)=$(2)

# Random two-state start of the slice: $(call SIM_RANDOM_START,SEED,MODULE)
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)

# File list whose paths are relative to the list
SIM_FILE_LIST = -F $(1)

# Gate-level runs: cell models without their timing checks and path delays
SIM_NETLIST_OPTIONS = -nospecify
