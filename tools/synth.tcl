# gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR
# with SYNTH_LIBS, SYNTH_LEFS, SYNTH_DONT_USE, SYNTH_BLACKBOXES and SYNTH_THREADS
# taken from the environment
lassign $argv top file_list sdc out_dir

proc list_words {path} {
  set words {}
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    regsub {(//|#).*} $line {} line
    foreach word $line {
      lappend words $word
    }
  }
  close $channel
  return $words
}

# file list words as read_rtl options and files
proc rtl_arguments {path} {
  set arguments {}
  set words [list_words $path]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -glob -- $word {
      -f -
      -F {
        incr i
        lappend arguments {*}[rtl_arguments [lindex $words $i]]
      }
      +incdir+* {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} {
            lappend arguments -include $dir
          }
        }
      }
      +define+* {
        foreach definition [lrange [split $word +] 2 end] {
          if {$definition ne ""} {
            lappend arguments -define $definition
          }
        }
      }
      -* -
      +* {
        error "file list option $word is not handled"
      }
      default {
        lappend arguments $word
      }
    }
  }
  return $arguments
}

file mkdir $out_dir
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 2}]

read_liberty -dont_use $::env(SYNTH_DONT_USE) {*}$::env(SYNTH_LIBS)
if {[info exists ::env(SYNTH_LEFS)] && $::env(SYNTH_LEFS) ne ""} {
  read_lef {*}$::env(SYNTH_LEFS)
}

# registers keep their polarity so the netlist compares register by register
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_ni

set blackboxes {}
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    lappend blackboxes -blackbox $module
  }
}
read_rtl -top $top {*}$blackboxes {*}[rtl_arguments $file_list]
read_sdc $sdc

# speed keeps working past the clock, which leaves margin for the layout's wires
synthesize -goal speed -stages $out_dir/stages
write_netlist $out_dir/netlist.v

# word-level reference of the same RTL for the equivalence check
write_reference -findings $out_dir/ref_findings.txt $out_dir/ref.v

report_results > $out_dir/results.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_cell_usage > $out_dir/cells.txt

set results [read [open $out_dir/results.txt]]
set summary [open $out_dir/report.txt w]
puts $summary "top $top"
puts $summary "period [get_property [get_clocks clk] period] ps"
puts $summary $results
puts $summary "worst paths"
puts $summary [read [open $out_dir/paths.txt]]
puts $summary "cells"
puts $summary [read [open $out_dir/cells.txt]]
close $summary

# figures for the checks of make synth, with the slack at the period of the constraints
set figures [open $out_dir/figures.txt w]
puts $figures "period [get_property [get_clocks clk] period]"
puts $figures "worst_slack [worst_slack -max -as_given]"
foreach name {registers cells area} {
  if {[regexp -line "^$name (\[0-9.\]+)\$" $results -> value]} {
    puts $figures "$name $value"
  }
}
close $figures
