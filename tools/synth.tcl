# Synthesis of the slice or of one unit, with timing grouped by top-level instance.
# Words are key=value: top, out, sdc, list (file lists, paths relative to the list), file,
# define, param, lib (in reading order), dont_use, threads, reset, unit (instances to group
# by), keep (modules whose border stays, to see which unit a path crosses) and netlist (file
# name inside out), stages (folder of the inner stages for the equivalence check), effort
# (of the build, medium unless given) and pin_trees (loads from which synthesis builds buffer
# trees itself, left to layout unless given).

array set single {top "" out "" sdc "" threads 2 netlist "" dont_use "" reset "" stages "" effort medium pin_trees ""}
array set multi {list {} file {} define {} param {} lib {} unit {} keep {}}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: word '$word' is not key=value"
  }
  set key [string range $word 0 [expr {$split - 1}]]
  set value [string range $word [expr {$split + 1}] end]
  if {[info exists single($key)]} {
    set single($key) $value
  } elseif {[info exists multi($key)]} {
    lappend multi($key) $value
  } else {
    error "synth.tcl: unknown key '$key'"
  }
}
foreach key {top out sdc netlist} {
  if {$single($key) eq ""} {
    error "synth.tcl: $key= is missing"
  }
}
if {[llength $multi(lib)] == 0} {
  error "synth.tcl: no lib= given"
}
set out $single(out)
file mkdir $out

# File lists: comments, -G parameters, -D defines and source files
proc read_file_list {path} {
  global multi
  set base [file dirname [file normalize $path]]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    foreach word $line {
      if {[string match -G* $word]} {
        set parameter [string range $word 2 end]
        set name [lindex [split $parameter =] 0]
        # A parameter given on the command line wins over the list
        set given 0
        foreach other $multi(param) {
          if {[lindex [split $other =] 0] eq $name} {
            set given 1
          }
        }
        if {!$given} {
          lappend multi(param) $parameter
        }
      } elseif {[string match -D* $word]} {
        lappend multi(define) [string range $word 2 end]
      } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
        error "synth.tcl: $path: option '$word' is not understood"
      } else {
        lappend multi(file) [file join $base $word]
      }
    }
  }
}

set sources {}
foreach list $multi(list) {
  set before $multi(file)
  set multi(file) {}
  read_file_list $list
  set sources [concat $sources $multi(file)]
  set multi(file) $before
}
set sources [concat $sources $multi(file)]

# Libraries, cells first and macros last
foreach lib $multi(lib) {
  read_liberty $lib
}
if {$single(dont_use) ne ""} {
  set_dont_use $single(dont_use)
}
set_thread_count $single(threads)

# Unread macros stay, so that the counts and area hold the whole array even where a field
# has no reader yet. Registers keep their polarity for the equivalence check.
set_design_rules -keep_macros -same_polarity
if {$single(reset) ne ""} {
  set_reset_inputs $single(reset)
}
if {[llength $multi(keep)] > 0} {
  set_keep_hierarchy -across $multi(keep)
}

# Design
set options [list -top $single(top)]
foreach define $multi(define) {
  lappend options -define $define
}
foreach parameter $multi(param) {
  lappend options -parameter $parameter
}
read_rtl {*}$options {*}$sources
read_sdc $single(sdc)
if {$single(pin_trees) ne ""} {
  set_layout_estimate -figures [list pin_trees $single(pin_trees)]
}

if {$single(stages) ne ""} {
  file delete -force $single(stages)
  synthesize -effort $single(effort) -stages $single(stages)
} else {
  synthesize -effort $single(effort)
}

write_netlist [file join $out $single(netlist)]
report_results > [file join $out synth_results.rpt]
report_cell_usage > [file join $out synth_cells.rpt]
report_memories > [file join $out synth_memories.rpt]
report_estimate > [file join $out synth_estimate.rpt]

# Counts
set registers [all_registers -cells]
set macro_count 0
set flop_count 0
set latch_count 0
array set macro_kinds {}
foreach cell $registers {
  set kind [get_property $cell ref_name]
  if {[get_property $cell is_macro]} {
    incr macro_count
    if {[info exists macro_kinds($kind)]} {
      incr macro_kinds($kind)
    } else {
      set macro_kinds($kind) 1
    }
  } elseif {[string match DFF* $kind]} {
    incr flop_count
  } else {
    incr latch_count
  }
}
set channel [open [file join $out synth_counts.txt] w]
puts $channel "cells [llength [get_cells *]]"
puts $channel "flops $flop_count"
puts $channel "other_registers $latch_count"
puts $channel "macros $macro_count"
foreach kind [lsort [array names macro_kinds]] {
  puts $channel "macro $kind $macro_kinds($kind)"
}
puts $channel "worst_slack [worst_slack -max]"
puts $channel "total_negative_slack [total_negative_slack -max]"
close $channel

# Endpoints by unit. Register and macro data pins go to the instance that holds them, and
# output ports form a group of their own.
array set unit_pins {}
set groups [concat $multi(unit) top]
foreach unit $groups {
  set unit_pins($unit) {}
}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set unit top
  foreach candidate $multi(unit) {
    if {[string match "$candidate.*" $name] || [string match "$candidate/*" $name]} {
      set unit $candidate
      break
    }
  }
  lappend unit_pins($unit) $pin
}
set unit_pins(ports) [all_outputs]
lappend groups ports

# Worst slack and failing endpoints of each group
set channel [open [file join $out synth_counts.txt] a]
foreach unit $groups {
  set worst none
  set failing 0
  foreach pin $unit_pins($unit) {
    set slack [get_property $pin slack_max]
    if {$slack >= 1e29} {
      continue
    }
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      incr failing
    }
  }
  puts $channel "group $unit endpoints [llength $unit_pins($unit)] worst $worst failing $failing"
}
close $channel

set timing [file join $out synth_timing.rpt]
set channel [open $timing w]
close $channel
foreach unit $groups {
  set channel [open $timing a]
  puts $channel "=== group $unit endpoints [llength $unit_pins($unit)]"
  close $channel
  if {[llength $unit_pins($unit)] == 0} {
    continue
  }
  report_checks -to $unit_pins($unit) -path_count 20 -format end >> $timing
  set channel [open $timing a]
  puts $channel "=== paths $unit"
  close $channel
  report_checks -to $unit_pins($unit) -path_count 3 >> $timing
}
set channel [open $timing a]
puts $channel "=== end"
close $channel
