[tasks]
order_read
order_write
once_read
once_write
budget

# The order and delivery properties are checked to a bound. Neither abc pdr nor BMC beyond
# thirteen cycles finished in ten minutes on this model.
[options]
order_read: mode bmc
order_read: depth 13
order_write: mode bmc
order_write: depth 13
once_read: mode bmc
once_read: depth 13
once_write: mode bmc
once_write: depth 13
budget: mode prove
budget: depth 3
multiclock off

[engines]
~budget: abc bmc3
budget: smtbmc bitwuzla

[script]
order_read: read_slang -DSYNTHESIS -DFORMAL -G CHECK_WRITE=0 -G CHECK_ONCE=0 -G CHECK_BUDGET=0 crl_mbr_pkg.sv crl_ram_1r1w.sv crl_mbr_slice.sv crl_mbr_error_slot.sv crl_mbr_read_queues.sv crl_mbr_write_queues.sv crl_mbr_budget.sv crl_mbr_arbiter.sv crl_mbr_downstream.sv crl_mbr_regs.sv crl_mbr.sv crl_mbr_formal.sv --top crl_mbr_formal
order_write: read_slang -DSYNTHESIS -DFORMAL -G CHECK_READ=0 -G CHECK_ONCE=0 -G CHECK_BUDGET=0 crl_mbr_pkg.sv crl_ram_1r1w.sv crl_mbr_slice.sv crl_mbr_error_slot.sv crl_mbr_read_queues.sv crl_mbr_write_queues.sv crl_mbr_budget.sv crl_mbr_arbiter.sv crl_mbr_downstream.sv crl_mbr_regs.sv crl_mbr.sv crl_mbr_formal.sv --top crl_mbr_formal
once_read: read_slang -DSYNTHESIS -DFORMAL -G CHECK_WRITE=0 -G CHECK_ORDER=0 -G CHECK_BUDGET=0 crl_mbr_pkg.sv crl_ram_1r1w.sv crl_mbr_slice.sv crl_mbr_error_slot.sv crl_mbr_read_queues.sv crl_mbr_write_queues.sv crl_mbr_budget.sv crl_mbr_arbiter.sv crl_mbr_downstream.sv crl_mbr_regs.sv crl_mbr.sv crl_mbr_formal.sv --top crl_mbr_formal
once_write: read_slang -DSYNTHESIS -DFORMAL -G CHECK_READ=0 -G CHECK_ORDER=0 -G CHECK_BUDGET=0 crl_mbr_pkg.sv crl_ram_1r1w.sv crl_mbr_slice.sv crl_mbr_error_slot.sv crl_mbr_read_queues.sv crl_mbr_write_queues.sv crl_mbr_budget.sv crl_mbr_arbiter.sv crl_mbr_downstream.sv crl_mbr_regs.sv crl_mbr.sv crl_mbr_formal.sv --top crl_mbr_formal
budget: read_slang -DSYNTHESIS -DFORMAL -G CHECK_READ=0 -G CHECK_WRITE=0 -G CHECK_ORDER=0 -G CHECK_ONCE=0 crl_mbr_pkg.sv crl_ram_1r1w.sv crl_mbr_slice.sv crl_mbr_error_slot.sv crl_mbr_read_queues.sv crl_mbr_write_queues.sv crl_mbr_budget.sv crl_mbr_arbiter.sv crl_mbr_downstream.sv crl_mbr_regs.sv crl_mbr.sv crl_mbr_formal.sv --top crl_mbr_formal
prep -top crl_mbr_formal
flatten
# Classes are left free for the order and delivery proofs, and eligibility for the budget
# proof. Both only widen what the arbiters may see.
~budget: cutpoint crl_mbr_formal/u_dut.part_class crl_mbr_formal/u_dut.rd_port_ok crl_mbr_formal/u_dut.wr_port_ok
budget: cutpoint crl_mbr_formal/u_dut.rd_eligible crl_mbr_formal/u_dut.wr_eligible
memory_map
opt -full
# With the outputs internal, only the logic that reaches a check is kept
delete -output w:o_*
opt_clean -purge
splitcells
splitnets
opt -full
opt_clean -purge
setundef -undriven -anyseq

[files]
../../rtl/mbr/crl_mbr_pkg.sv
../../rtl/crl_ram_1r1w.sv
../../rtl/mbr/crl_mbr_slice.sv
../../rtl/mbr/crl_mbr_error_slot.sv
../../rtl/mbr/crl_mbr_read_queues.sv
../../rtl/mbr/crl_mbr_write_queues.sv
../../rtl/mbr/crl_mbr_budget.sv
../../rtl/mbr/crl_mbr_arbiter.sv
../../rtl/mbr/crl_mbr_downstream.sv
../../rtl/mbr/crl_mbr_regs.sv
../../rtl/mbr/crl_mbr.sv
crl_mbr_formal.sv
