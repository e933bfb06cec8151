// Memory-bandwidth regulator
crl_mbr_pkg.sv
../crl_ram_1r1w.sv
crl_mbr_slice.sv
crl_mbr_error_slot.sv
crl_mbr_read_queues.sv
crl_mbr_write_queues.sv
crl_mbr_budget.sv
crl_mbr_arbiter.sv
crl_mbr_downstream.sv
crl_mbr_regs.sv
crl_mbr.sv
