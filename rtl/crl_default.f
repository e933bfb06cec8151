// Default build, every feature in
crl_pkg.sv
crl_regs_pkg.sv
crl_ram_1p.sv
crl_ram_1r1w.sv
crl_reset_seen.sv
crl_wrr_arbiter.sv
crl_ingress_wake.sv
crl_ingress_write_queue.sv
crl_ingress_accept.sv
crl_ingress_table.sv
crl_ingress_wait.sv
crl_ingress_issue.sv
crl_ingress.sv
crl_tag_array.sv
crl_predictor.sv
crl_victim_select.sv
crl_tag_ways.sv
crl_tag_choice.sv
crl_tag_outcome.sv
crl_tag_match.sv
crl_tag_occupancy.sv
crl_tag_maint.sv
crl_tag_decision.sv
crl_tag_pipe.sv
crl_mshr_quota.sv
crl_mshr_ar_queue.sv
crl_fill_slots.sv
crl_mshr_file.sv
crl_bank.sv
crl_data_banks.sv
crl_wbb_entries.sv
crl_wbb_drain.sv
crl_wbb_read_queue.sv
crl_wbb.sv
crl_read_tracker.sv
crl_responses.sv
crl_regs_config.sv
crl_regs_status.sv
crl_regs.sv
crl_maint.sv
crl_feedback.sv
crl_llc_slice.sv
