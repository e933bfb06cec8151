# Memory-bandwidth regulator constraints. Times are in ps and loads in fF, the units of the
# ASAP7 cell libraries, which are read before the macro libraries.

set clock_period 2353

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Port groups
set upstream_in [get_ports i_s_*]
set upstream_out [get_ports o_s_*]
set controller_in [get_ports i_m_*]
set controller_out [get_ports o_m_*]
set apb_in [get_ports i_apb_*]
set apb_out [get_ports o_apb_*]
set sideband_out [get_ports {o_rd_credit* o_wr_credit* o_irq}]
set reset_in [get_ports i_rst_n]

# The memory network port launches from a register, but its valid and ready logic and the
# wire to the regulator take up to 35% of the cycle, and we keep the same share on the way
# back. The minimum is a bare clock-to-output.
set_input_delay -clock i_clk -max 820 $upstream_in
set_input_delay -clock i_clk -min 40 $upstream_in
set_output_delay -clock i_clk -max 820 $upstream_out
set_output_delay -clock i_clk -min 10 $upstream_out

# The controller port sits next to the regulator, but its command queue takes the request
# in the same cycle, so it gets 30% of the cycle each way.
set_input_delay -clock i_clk -max 700 $controller_in
set_input_delay -clock i_clk -min 40 $controller_in
set_output_delay -clock i_clk -max 700 $controller_out
set_output_delay -clock i_clk -min 10 $controller_out

# APB comes through the register bus decoder, which is allowed 40% of the cycle. Reads
# return through the same decoder.
set_input_delay -clock i_clk -max 940 $apb_in
set_input_delay -clock i_clk -min 40 $apb_in
set_output_delay -clock i_clk -max 940 $apb_out
set_output_delay -clock i_clk -min 10 $apb_out

# The credits go back across the network port to the per-partition counters of the master,
# and the interrupt to the interrupt controller, both of which register them first.
set_output_delay -clock i_clk -max 820 $sideband_out
set_output_delay -clock i_clk -min 10 $sideband_out

# The reset comes from a reset synchronizer. It fans out to every control register and stays
# unbuffered until placement, so before that it is declared false. A step that reads this
# file with CRL_RESET_TIMED=1 in the environment times it.
set_input_delay -clock i_clk -max 600 $reset_in
set_input_delay -clock i_clk -min 40 $reset_in
if {![info exists ::env(CRL_RESET_TIMED)] || $::env(CRL_RESET_TIMED) != 1} {
  set_false_path -from $reset_in
}

# Port drive and load, a mid-size buffer in and about 20 um of wire and a flop pin out
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports i_clk]]
set_load 4 [all_outputs]
