# Port delays from the clock tree, then the repair of the clock tree step

# The SDC times the ports against the ideal clock, while the registers behind them see several
# hundred ps of tree latency, so every input path looked like a hold miss of about that latency
# and was padded with chains of buffers. The neighbours of a block hang on the same tile clock
# tree, and we budget their flops to be clocked no earlier than the earliest flop clock pin of the
# block. So once the tree is built, every port delay of the SDC is set again relative to that
# pin, at each corner. The flow's own repair of this step is skipped (SKIP_CTS_REPAIR_TIMING)
# and runs here instead, after the change.

# The block's own SDC, as the flow keeps it among its synthesis results. SDC_FILE itself is
# only passed to the synthesis step.
set ::crl_sdc_file [file join $::env(RESULTS_DIR) 1_2_yosys.sdc]
if {![file exists $::crl_sdc_file]} {
  error "no SDC at $::crl_sdc_file"
}

# The macros are clocked early on taps of their own, so only flops count
proc crl_earliest_clock_pin {} {
  set best_pin ""
  set best_arrival ""
  foreach pin [all_registers -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {![string match *_ASAP7_* [get_property $cell ref_name]]} {
      continue
    }
    set arrival [get_property $pin arrival_min_rise]
    if {$best_arrival eq "" || $arrival < $best_arrival} {
      set best_arrival $arrival
      set best_pin [get_full_name $pin]
    }
  }
  if {$best_pin eq ""} {
    error "no flop clock pin found"
  }
  report_clock_latency > [file join $::env(REPORTS_DIR) 4_cts_latency.rpt]
  puts [format "Earliest flop clock pin %s, %.1f ps" $best_pin $best_arrival]
  return $best_pin
}

proc crl_reference_port_delays {pin_name} {
  set ::crl_reference_pin [get_pins $pin_name]
  set sdc_file $::crl_sdc_file
  set channel [open $sdc_file]
  set lines [split [read $channel] \n]
  close $channel

  # Port groups and delays exactly as the SDC gives them
  set count 0
  foreach line $lines {
    if {[regexp {^set [a-z_]+ } $line]} {
      uplevel #0 $line
    } elseif {[regexp {^set_(input|output)_delay .*-clock } $line]} {
      uplevel #0 [string map [list " -clock " " -reference_pin \$::crl_reference_pin -clock "] $line]
      incr count
    }
  }
  if {$count == 0} {
    error "no port delay found in $sdc_file"
  }
  puts "Port delays set relative to $pin_name: $count"
}

crl_reference_port_delays [crl_earliest_clock_pin]

# Repair as the clock tree step does it
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
