# Port delays from the clock tree, then the repair of the clock tree step

# The SDC times the ports against the ideal clock, while the registers behind them see several
# hundred ps of tree latency, so every input path looked like a hold miss of about that latency
# and was padded with chains of buffers. The neighbours of the slice hang on the same tile clock
# tree, and we budget their flops to be clocked no earlier than the earliest clock pin of the
# slice. So once the tree is built, every port delay of the SDC is set again relative to that
# pin, at each corner. The flow's own repair of this step is skipped (SKIP_CTS_REPAIR_TIMING)
# and runs here instead, after the change.

set crl_sdc_file [file join [file dirname [info script]] crl_llc_slice.sdc]

proc crl_earliest_clock_pin {} {
  set report [file join $::env(REPORTS_DIR) 4_cts_latency.rpt]
  report_clock_latency > $report
  set channel [open $report]
  set text [read $channel]
  close $channel

  # The min column starts near the left margin, the max column further in
  set best_pin ""
  set best_latency ""
  foreach line [split $text \n] {
    if {[regexp {^\s{0,4}(-?[0-9.]+)\s+network latency (\S+)} $line -> latency pin]} {
      if {$best_latency eq "" || $latency < $best_latency} {
        set best_latency $latency
        set best_pin $pin
      }
    }
  }
  if {$best_pin eq ""} {
    error "no clock latency found in $report"
  }
  puts "Earliest clock pin $best_pin, $best_latency ps"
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
