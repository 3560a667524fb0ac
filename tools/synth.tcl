# Synthesis of one build for the ASAP7 slow corner.
# Words: top=NAME files=LIST.f sdc=FILE out=DIR threads=N reset=PORT dont_use={PATTERNS} libs={FILES}
# and stages=no for a netlist without the inner stages, keep={MODULES} for modules that stay as
# modules of the netlist with the ports of the text.
# The cell libraries come first in libs and the macro libraries last, since the first sets the units.

foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set option($key) $value
}
foreach key {top files sdc out threads libs} {
  if {![info exists option($key)]} {
    error "synth.tcl: $key= is missing"
  }
}
foreach key {dont_use reset keep} {
  if {![info exists option($key)]} {
    set option($key) {}
  }
}
if {![info exists option(stages)]} {
  set option(stages) yes
}

# FILE LIST
proc read_file_list {path} {
  set sources {}
  set defines {}
  set includes {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+define\+(.*)$} $word -> names]} {
        foreach name [split $names +] {
          if {$name ne ""} {
            lappend defines $name
          }
        }
      } elseif {[regexp {^\+incdir\+(.*)$} $word -> folders]} {
        foreach folder [split $folders +] {
          if {$folder ne ""} {
            lappend includes $folder
          }
        }
      } elseif {[string match *.vlt $word]} {
        continue
      } else {
        lappend sources $word
      }
    }
  }
  close $channel
  return [list $sources $defines $includes]
}

lassign [read_file_list $option(files)] sources defines includes
set read_words [list -top $option(top)]
foreach name $defines {
  lappend read_words -define $name
}
foreach folder $includes {
  lappend read_words -include $folder
}

# LIBRARIES AND SOURCES
file mkdir $option(out)
set_thread_count $option(threads)
foreach library $option(libs) {
  read_liberty $library
}
if {[llength $option(dont_use)] > 0} {
  set_dont_use $option(dont_use)
}
read_rtl {*}$read_words {*}$sources
if {$option(reset) ne ""} {
  set_reset_inputs $option(reset)
}
if {[llength $option(keep)] > 0} {
  set_keep_hierarchy -ports {*}$option(keep)
}
set_design_rules -same_polarity
read_sdc $option(sdc)

# SYNTHESIS
if {$option(stages) eq "no"} {
  synthesize
} else {
  synthesize -stages $option(out)/stages
}
write_netlist $option(out)/$option(top).v

# REPORTS
report_results > $option(out)/results.txt
report_cell_usage > $option(out)/cells.txt
report_checks -path_count 20 > $option(out)/timing.txt

# SUMMARY
# ideal_slack_ps is timed with ideal clocks and wires by fan-out alone, before layout buffers the
# high-fanout nets. The slack by the estimate of the layout is in the note FLOW-040 at the end of
# the run, and synth_command adds it from the run record.
set cells [get_cells *]
set macros 0
foreach cell $cells {
  if {[get_property $cell is_macro]} {
    incr macros
  }
}
set channel [open $option(out)/results.txt r]
set results [read $channel]
close $channel
if {![regexp -line {^registers\s+(\d+)} $results -> registers]} {
  error "synth.tcl: no register count in results.txt"
}
set slack [worst_slack -max]
set summary [open $option(out)/summary.txt w]
puts $summary "cells [llength $cells]"
puts $summary "registers $registers"
puts $summary "macros $macros"
puts $summary "ideal_slack_ps $slack"
close $summary
puts "cells [llength $cells], registers $registers, macros $macros, worst slack with ideal wires $slack ps"
