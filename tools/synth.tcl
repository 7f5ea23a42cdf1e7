set options(top) {}
set options(f) {}
set options(sdc) {}
set options(out) {}
set options(threads) 1
set options(paths) 20
set options(effort) medium
set options(stages) {}
foreach name {define lib lef dont_use keep} {
  set options($name) {}
}

# words: -top T -f LIST -sdc SDC -out DIR, then any of the options above
set words $argv
while {[llength $words] > 0} {
  set words [lassign $words flag value]
  set name [string range $flag 1 end]
  if {![string match -* $flag] || ![info exists options($name)] || $value eq {}} {
    puts stderr "synth.tcl: bad argument '$flag $value'"
    exit 2
  }
  if {$name in {define lib lef dont_use keep}} {
    lappend options($name) $value
  } else {
    set options($name) $value
  }
}
foreach name {top f sdc out} {
  if {$options($name) eq {}} {
    puts stderr "synth.tcl: -$name is required"
    exit 2
  }
}

# file lists: +incdir+, -f and one source a line, paths from the current folder
proc read_file_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text \n] {
    set line [string trim [regsub {//.*$} $line {}]]
    if {$line eq {}} {
      continue
    }
    if {[regexp {^\+incdir\+(.*?)\+?$} $line -> folder]} {
      lappend includes $folder
    } elseif {[regexp {^-f\s+(\S+)$} $line -> inner]} {
      read_file_list $inner sources includes
    } elseif {[string match -* $line] || [string match +* $line]} {
      puts stderr "synth.tcl: $path: unknown entry '$line'"
      exit 2
    } else {
      lappend sources $line
    }
  }
}

set sources {}
set includes {}
read_file_list $options(f) sources includes
file mkdir $options(out)

# libraries, in the order given because the first sets the time unit
set_thread_count $options(threads)
foreach lib $options(lib) {
  read_liberty $lib
}
if {[llength $options(dont_use)] > 0} {
  set_dont_use $options(dont_use)
}
if {[llength $options(lef)] > 0} {
  read_lef $options(lef)
}

# design
set read_args [list -top $options(top)]
foreach folder $includes {
  lappend read_args -include $folder
}
foreach name $options(define) {
  lappend read_args -define $name
}
read_rtl {*}$read_args $sources

set_design_rules -same_polarity -no_loops

# Buffer trees towards the data pins of registers and macros are built here
# instead of being left to layout. Without them the timing report sees, for
# example, one flop driving the address pins of 64 register files unbuffered.
set_layout_estimate -figures {pin_trees 4}
if {[llength $options(keep)] > 0} {
  set_keep_hierarchy $options(keep)
}
read_sdc $options(sdc)

set synthesize_args [list -effort $options(effort)]
if {$options(stages) ne {}} {
  lappend synthesize_args -stages $options(stages)
}
synthesize {*}$synthesize_args

# netlist and reports
set out $options(out)
write_netlist $out/netlist.v
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_cell_usage -flat > $out/cells_flat.rpt
report_memories > $out/memories.rpt
report_estimate > $out/estimate.rpt
report_check_types > $out/design_rules.rpt

# timing: totals, every endpoint on one line, full paths of the worst
report_wns -digits 1 > $out/timing.rpt
report_tns -digits 1 >> $out/timing.rpt
report_worst_slack -digits 1 >> $out/timing.rpt
report_checks -path_count 10000000 -format end -digits 1 > $out/endpoints.rpt
report_checks -path_count $options(paths) -digits 1 > $out/paths.rpt
report_checks -path_count 10000000 -slack_max 0 -digits 1 > $out/failing.rpt
