# =============================================================================
# pnr_report.tcl : slack per corner, unrouted nets and port delays
# =============================================================================

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]

# =============================================================================
# Setup and hold at each corner
# =============================================================================
foreach corner $::env(CORNERS) {
  set setup_worst [worst_slack -max -corner $corner]
  set setup_tns   [total_negative_slack -max -corner $corner]
  set hold_worst  [worst_slack -min -corner $corner]
  set hold_tns    [total_negative_slack -min -corner $corner]
  puts $report [format "corner %s setup_worst %.2f setup_tns %.2f hold_worst %.2f hold_tns %.2f" \
                  $corner $setup_worst $setup_tns $hold_worst $hold_tns]
}

# =============================================================================
# Signal nets without wires
# =============================================================================
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts $report "unrouted [$net getName]"
  }
}
puts $report "unrouted_nets $unrouted"

# =============================================================================
# Minimum and maximum delay on every port
# =============================================================================
# The constraints as the timer holds them, one port list per line
set sdc_file $::env(RESULTS_DIR)/6_ports.sdc
write_sdc -no_timestamp $sdc_file
set channel [open $sdc_file r]
set sdc_text [read $channel]
close $channel

array unset ::bh_delay_kinds
array set ::bh_delay_kinds {}
foreach line [split [string map [list "\\\n" " "] $sdc_text] "\n"] {
  if {![regexp {^set_(input|output)_delay\s} $line -> direction]} {
    continue
  }
  set kinds {}
  if {[regexp {\s-min\s} $line]} {
    lappend kinds min
  }
  if {[regexp {\s-max\s} $line]} {
    lappend kinds max
  }
  if {$kinds eq ""} {
    set kinds {min max}
  }
  foreach {all names} [regexp -all -inline {get_ports\s+\{([^\}]*)\}} $line] {
    foreach name $names {
      set name [string map {"\\" ""} $name]
      foreach kind $kinds {
        set ::bh_delay_kinds($direction,$name,$kind) 1
      }
    }
  }
}

proc port_has {direction name kind} {
  regsub {\[[0-9]+\]$} $name "" bus
  return [expr {[info exists ::bh_delay_kinds($direction,$name,$kind)] ||
                [info exists ::bh_delay_kinds($direction,$bus,$kind)]}]
}

set missing 0
set ports 0
foreach {direction port_list} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $port_list {
    set name [get_full_name $port]
    incr ports
    foreach kind {min max} {
      if {![port_has $direction $name $kind]} {
        incr missing
        puts $report "no_${kind}_delay $direction $name"
      }
    }
  }
}
puts $report "ports_checked $ports"
puts $report "port_delays_missing $missing"
close $report
