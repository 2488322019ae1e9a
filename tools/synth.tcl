# Synthesis of one top

# Take the words of the command line
set options [dict create -parameters {} -dont_use {} -reset {} -threads 1 -stages {}]
foreach {name value} $argv {
  dict set options $name $value
}
foreach name {-top -list -sdc -libs -out} {
  if {![dict exists $options $name]} {
    puts stderr "synth.tcl: $name is missing"
    exit 2
  }
}
set out [dict get $options -out]
file mkdir $out

# Expand a file list into sources and include folders
proc read_list {path sources_name includes_name} {
  upvar $sources_name sources $includes_name includes
  set channel [open $path]
  set text [regsub -all -line {//.*$} [read $channel] ""]
  close $channel
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_list [lindex $words $index] sources includes
    } elseif {[string match "+incdir+*" $word]} {
      foreach folder [split [string range $word 8 end] +] {
        if {$folder ne "" && [lsearch -exact $includes $folder] < 0} {
          lappend includes $folder
        }
      }
    } elseif {[string match {[-+]*} $word]} {
      puts stderr "synth.tcl: $path: unknown option $word"
      exit 2
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set includes {}
read_list [dict get $options -list] sources includes

# Read libraries and design
set_thread_count [dict get $options -threads]
foreach library [dict get $options -libs] {
  read_liberty $library
}
foreach pattern [dict get $options -dont_use] {
  set_dont_use $pattern
}

set read_options [list -top [dict get $options -top]]
foreach folder $includes {
  lappend read_options -include $folder
}
foreach parameter [dict get $options -parameters] {
  lappend read_options -parameter $parameter
}
# Keep the register copies that the RTL makes, one per group of loads (the
# reset synchronizer's last stage, shared operands), which equal-register
# merging would otherwise join again
set_keep_registers

read_rtl {*}$read_options {*}$sources

# Keep register polarity so that the equivalence check can pair registers
set_design_rules -same_polarity

# Gate the synchronous resets where a four-state simulation of the netlist
# would else keep an unknown value after reset
if {[dict get $options -reset] ne {}} {
  set_reset_inputs [dict get $options -reset]
}
set_reset_gates -where_needed

read_sdc [dict get $options -sdc]

# Build with a late derate of 15% on the cell delays of data paths, then
# take it off for the reports of the netlist. Synthesis trades all spare time
# for area, and its ideal-clock timing of the same netlist, with wires by
# fan-out alone, runs later than its layout estimate. The estimate itself is
# kept from synthesis, so it still carries the derate. Keep the inner stages
# where the equivalence check asks for them.
set_timing_derate -late -data 1.15
if {[dict get $options -stages] ne {}} {
  synthesize -stages [dict get $options -stages]
} else {
  synthesize
}
unset_timing_derate

# Write netlist and reports
set top [dict get $options -top]
write_netlist $out/$top.v
report_results > $out/results.txt
report_estimate > $out/estimate.txt
report_checks -path_count 20 > $out/timing.txt
report_cell_usage > $out/area.txt

# Worst slack by the layout estimate, and by ideal clocks
set channel [open $out/estimate.txt]
set estimate_slacks [regexp -all -inline {slack (-?[0-9.]+)} [read $channel]]
close $channel
set layout_slack {}
foreach {match slack} $estimate_slacks {
  if {$layout_slack eq {} || $slack < $layout_slack} {
    set layout_slack $slack
  }
}
if {$layout_slack eq {}} {
  puts stderr "synth.tcl: no path slack in $out/estimate.txt"
  exit 1
}

set summary [open $out/summary.txt w]
puts $summary "design $top [dict get $options -parameters]"
puts $summary "worst slack [format %.1f $layout_slack] ps (layout estimate, with the 15% synthesis derate)"
puts $summary "worst slack [format %.1f [worst_slack]] ps (ideal clocks)"
puts $summary "total negative slack [format %.1f [total_negative_slack]] ps (ideal clocks)"
close $summary
report_design_area >> $out/summary.txt
