# =============================================================================
# synth.tcl : gatesyn run for one top with timing reports
# =============================================================================

# =============================================================================
# Arguments
# =============================================================================
array set option {
  -top      ""
  -out      ""
  -sdc      ""
  -lists    {}
  -libs     {}
  -params   {}
  -threads  1
  -dont_use {}
  -mem_bits 4096
  -hier     0
  -stages   ""
  -ref      ""
}

foreach {name value} $argv {
  if {![info exists option($name)]} {
    puts stderr "synth.tcl: unknown option $name"
    exit 2
  }
  set option($name) $value
}

foreach name {-top -out -sdc -lists -libs} {
  if {$option($name) eq ""} {
    puts stderr "synth.tcl: $name is required"
    exit 2
  }
}

set top     $option(-top)
set out_dir $option(-out)
file mkdir $out_dir

# =============================================================================
# File lists
# =============================================================================
# Checkers, bind files and testbench models never reach the netlist
proc shipped {path} {
  if {[regexp {(_chk|_bind)\.sv$} $path]} {
    return 0
  }
  if {[string match "dv/*" $path]} {
    return 0
  }
  return 1
}

proc expand_list {list_file} {
  set channel [open $list_file r]
  set text [read $channel]
  close $channel

  set text  [regsub -all -line {(//|#).*$} $text ""]
  set words [regexp -all -inline {\S+} $text]
  set files {}

  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f" || $word eq "-F"} {
      incr i
      lappend files {*}[expand_list [lindex $words $i]]
    } else {
      lappend files $word
    }
  }
  return $files
}

set sources {}
foreach list_file $option(-lists) {
  foreach path [expand_list $list_file] {
    if {[shipped $path] && [lsearch -exact $sources $path] < 0} {
      lappend sources $path
    }
  }
}

# =============================================================================
# Libraries and design
# =============================================================================
set_thread_count $option(-threads)

# Standard cells come first so that their picosecond unit holds
foreach lib $option(-libs) {
  read_liberty $lib
}

# Larger arrays belong behind the RAM wrappers
set_memory_limit $option(-mem_bits)

if {[llength $option(-dont_use)] > 0} {
  set_dont_use $option(-dont_use)
}

set parameters {}
foreach word $option(-params) {
  if {![regexp {^-G(\w+)=(\S+)$} $word -> name value]} {
    puts stderr "synth.tcl: parameter $word is not -GNAME=VALUE"
    exit 2
  }
  lappend parameters -parameter $name=$value
}

read_rtl -top $top {*}$parameters {*}$sources

# Registers keep the polarity of the RTL for the equivalence check
set_design_rules -same_polarity

# Kept modules name the units that a path crosses
if {$option(-hier)} {
  set_keep_hierarchy -all
}

read_sdc $option(-sdc)

# A reference run writes the RTL for the equivalence check and stops
if {$option(-ref) ne ""} {
  file mkdir [file dirname $option(-ref)]
  write_reference -findings $option(-ref).found $option(-ref)
  exit 0
}

# =============================================================================
# Synthesis
# =============================================================================
# Inner stages guide the equivalence check of this netlist and its layout
if {$option(-stages) ne ""} {
  file delete -force $option(-stages)
  synthesize -stages $option(-stages)
} else {
  synthesize
}

write_netlist $out_dir/$top.v

# =============================================================================
# Reports
# =============================================================================
proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

report_results                                  > $out_dir/results.rpt
report_cell_usage                               > $out_dir/cells.rpt
report_memories                                 > $out_dir/memories.rpt
report_check_types                              > $out_dir/limits.rpt
report_estimate -path_count 4                   > $out_dir/estimate.rpt
report_checks -path_count 10                    > $out_dir/paths.rpt
report_checks -path_count 10 -format end        > $out_dir/endpoints.rpt
report_checks -slack_max 0 -path_count 100000 -format end > $out_dir/failing.rpt

# Port to port, once per single-bit input, because an end-point report shows
# only the worst start of each output
set through_raw $out_dir/through_raw.rpt
close [open $through_raw w]
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {![string match {*\[*} $name]} {
    report_checks -from [get_ports $name] -to [all_outputs] -path_count 100 -format end >> $through_raw
  }
}

set through [open $out_dir/through.rpt w]
foreach line [split [read_text $through_raw] "\n"] {
  if {[string match "Endpoint *" $line]} {
    puts $through $line
  }
}
close $through
file delete $through_raw

# =============================================================================
# Summary
# =============================================================================
set keys    {cells registers area {worst slack} {total negative slack}}
set results [read_text $out_dir/results.rpt]
set figures {}
foreach key $keys {
  if {![regexp -line "^$key\\s+(\\S+)" $results -> value]} {
    puts stderr "synth.tcl: results.rpt has no '$key' line"
    exit 1
  }
  dict set figures $key $value
}

set failing 0
foreach line [split [read_text $out_dir/failing.rpt] "\n"] {
  if {[string match "Endpoint *" $line]} {
    incr failing
  }
}

set summary [open $out_dir/summary.txt w]
puts $summary [format "%-22s %s" "top" $top]
puts $summary [format "%-22s %s" "parameters" [expr {$option(-params) eq "" ? "defaults" : $option(-params)}]]
foreach key $keys {
  puts $summary [format "%-22s %s" $key [dict get $figures $key]]
}
puts $summary [format "%-22s %s" "failing endpoints" $failing]
puts $summary ""
puts $summary "Worst endpoints (ideal clock)"
puts $summary [format "  %10s  %-44s  %s" "slack" "start" "end"]

set path_lines 0
foreach line [split [read_text $out_dir/endpoints.rpt] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (\S+)(?:, from (\S+))?} $line -> end slack start]} {
    if {$start eq ""} {
      set start "-"
    }
    puts $summary [format "  %10s  %-44s  %s" $slack $start $end]
    incr path_lines
  }
}
close $summary

if {$path_lines == 0} {
  puts stderr "synth.tcl: endpoints.rpt lists no timed path"
  exit 1
}
