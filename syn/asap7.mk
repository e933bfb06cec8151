# ASAP7 libraries and macros of the synthesis run

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

# Slow corner, RVT cells. They come first because the first library sets the time unit.
ASAP7_SLOW_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Macros that the RAM tiles may choose
ASAP7_MACROS := fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
ASAP7_MACRO_LIBS := $(ASAP7_MACROS:%=$(ASAP7_LIB_DIR)/%.lib)
ASAP7_MACRO_LEFS := $(ASAP7_MACROS:%=$(ASAP7_DIR)/lef/%.lef)

# Cells the platform keeps out of synthesis
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Cell models for gate-level simulation
ASAP7_CELL_MODELS := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) $(ASAP7_DIR)/verilog/stdcell/empty.v
