# Ingress unit testbench on Verilator

ROOT := ../../..
BUILD ?= $(ROOT)/build/unit/ingress
SEED ?= 1
RTL_DIR ?= $(ROOT)/rtl
RTL := $(addprefix $(RTL_DIR)/,crl_pkg.sv crl_ram_1r1w.sv crl_wrr_arbiter.sv \
	crl_ingress_wake.sv crl_ingress_write_queue.sv crl_ingress_accept.sv \
	crl_ingress_table.sv crl_ingress_wait.sv crl_ingress_issue.sv crl_ingress.sv)

.PHONY: test build clean

test: build
	$(BUILD)/Vcrl_ingress_tb +verilator+seed+$(SEED)
	$(BUILD)/arbiter/Vtb_wrr_arbiter +verilator+seed+$(SEED)

build: $(BUILD)/Vcrl_ingress_tb $(BUILD)/arbiter/Vtb_wrr_arbiter

$(BUILD)/Vcrl_ingress_tb: $(RTL) crl_ingress_tb.sv
	mkdir -p $(BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module crl_ingress_tb -Mdir $(BUILD) $(RTL) crl_ingress_tb.sv

# The two models may build at once under make -j, so each makes its own folder first
$(BUILD)/arbiter/Vtb_wrr_arbiter: $(RTL_DIR)/crl_wrr_arbiter.sv tb_wrr_arbiter.sv
	mkdir -p $(BUILD)/arbiter
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_wrr_arbiter -Mdir $(BUILD)/arbiter $(RTL_DIR)/crl_wrr_arbiter.sv tb_wrr_arbiter.sv

clean:
	rm -rf $(BUILD)
