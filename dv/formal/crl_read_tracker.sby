[tasks]
order
bound
state

[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
order: read_slang -DSYNTHESIS -DFORMAL -G CHECK_BOUND=0 crl_pkg.sv crl_read_tracker.sv crl_read_tracker_formal.sv --top crl_read_tracker_formal
bound: read_slang -DSYNTHESIS -DFORMAL -G CHECK_ORDER=0 -G CHECK_STATE=0 crl_pkg.sv crl_read_tracker.sv crl_read_tracker_formal.sv --top crl_read_tracker_formal
state: read_slang -DSYNTHESIS -DFORMAL -G CHECK_ORDER=0 -G CHECK_BOUND=0 crl_pkg.sv crl_read_tracker.sv crl_read_tracker_formal.sv --top crl_read_tracker_formal
prep -top crl_read_tracker_formal
flatten
memory_map
opt -full
delete -output w:o_*
opt_clean -purge
setundef -undriven -anyseq

[files]
../../rtl/crl_pkg.sv
../../rtl/crl_read_tracker.sv
crl_read_tracker_formal.sv
