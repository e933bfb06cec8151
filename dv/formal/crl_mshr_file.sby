[tasks]
control
delivery_low
delivery_high

[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc bitwuzla

[script]
control: read_slang -DSYNTHESIS -DFORMAL -G LANE=0 -G CHECK_DELIVERY=0 crl_pkg.sv crl_ram_1r1w.sv crl_mshr_quota.sv crl_mshr_ar_queue.sv crl_fill_slots.sv crl_mshr_file.sv crl_mshr_file_formal.sv --top crl_mshr_file_formal
delivery_low: read_slang -DSYNTHESIS -DFORMAL -G LANE=0 -G CHECK_CONTROL=0 crl_pkg.sv crl_ram_1r1w.sv crl_mshr_quota.sv crl_mshr_ar_queue.sv crl_fill_slots.sv crl_mshr_file.sv crl_mshr_file_formal.sv --top crl_mshr_file_formal
delivery_high: read_slang -DSYNTHESIS -DFORMAL -G LANE=63 -G CHECK_CONTROL=0 crl_pkg.sv crl_ram_1r1w.sv crl_mshr_quota.sv crl_mshr_ar_queue.sv crl_fill_slots.sv crl_mshr_file.sv crl_mshr_file_formal.sv --top crl_mshr_file_formal
prep -top crl_mshr_file_formal
flatten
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
../../rtl/crl_pkg.sv
../../rtl/crl_ram_1r1w.sv
../../rtl/crl_mshr_quota.sv
../../rtl/crl_mshr_ar_queue.sv
../../rtl/crl_fill_slots.sv
../../rtl/crl_mshr_file.sv
crl_mshr_file_formal.sv
