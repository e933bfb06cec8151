# Ingress unit testbench on Verilator

ROOT := ../../..
BUILD ?= $(ROOT)/build/unit/ingress
SEED ?= 1
RTL_DIR ?= $(ROOT)/rtl
RTL := $(addprefix $(RTL_DIR)/,crl_pkg.sv crl_ram_1r1w.sv crl_wrr_arbiter.sv \
	crl_ingress_wake.sv crl_ingress_write_queue.sv crl_ingress_accept.sv \
	crl_ingress_table.sv crl_ingress_wait.sv crl_ingress_issue.sv crl_ingress.sv)

.PHONY: test clean

test: $(BUILD)/Vcrl_ingress_tb
	$(BUILD)/Vcrl_ingress_tb +verilator+seed+$(SEED)

$(BUILD)/Vcrl_ingress_tb: $(RTL) crl_ingress_tb.sv
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module crl_ingress_tb -Mdir $(BUILD) $(RTL) crl_ingress_tb.sv

clean:
	rm -rf $(BUILD)
