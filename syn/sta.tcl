# =============================================================================
# sta.tcl : placed-wire timing of a synthesized netlist
# =============================================================================

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "sta.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

set netlist     [setting STA_NETLIST]
set top         [setting STA_TOP]
set sdc_file    [setting STA_SDC]
set out_dir     [setting STA_OUT]
set threads     [setting STA_THREADS]
set utilization [setting STA_UTILIZATION]
set density     [setting STA_DENSITY]
set overflow    [setting STA_OVERFLOW]
set rc_file     [setting STA_RC]
set site        [setting STA_SITE]
set pin_layers  [setting STA_PIN_LAYERS]
set macro_halo  [setting STA_MACRO_HALO]
set dont_use    [setting STA_DONT_USE]
set max_wire    [setting STA_MAX_WIRE]

file mkdir $out_dir
set_thread_count $threads

# =============================================================================
# Libraries, netlist and constraints
# =============================================================================
# The technology LEF first, then cells and macros
foreach lef [setting STA_LEFS] {
  read_lef $lef
}

# Standard cells first, so that their picosecond unit holds
foreach lib [setting STA_LIBS] {
  read_liberty $lib
}

read_verilog $netlist
link_design $top
read_sdc $sdc_file

# Repair takes none of the cells that synthesis was barred from
set_dont_use $dont_use

# Per-layer wire resistance and capacitance of the platform
source $rc_file

# =============================================================================
# Floorplan and placement
# =============================================================================
initialize_floorplan -utilization $utilization -aspect_ratio 1 -core_space 2 -site $site
make_tracks

# Macros are placed and locked first, with the halo of the layout config
set macro_count 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macro_count
  }
}
if {$macro_count > 0} {
  rtl_macro_placer -halo_width $macro_halo -halo_height $macro_halo
}

place_pins -hor_layers [lindex $pin_layers 0] -ver_layers [lindex $pin_layers 1]
global_placement -density $density -overflow $overflow -skip_io

# =============================================================================
# Figures of one stage
# =============================================================================
# Requester RXDAT head into the data buffer poison bits
set poison_from [get_cells -quiet {u_link_req.u_rxdat.*}]
set poison_to   [get_cells -quiet {u_datapath.u_write.poison*}]
if {[llength $poison_from] == 0 || [llength $poison_to] == 0} {
  puts stderr "sta.tcl: the netlist has no poison group registers"
  exit 1
}

set report_fields {fanout cap slew input_pin}

proc path_row {path_end} {
  set start [get_full_name [get_property $path_end startpoint]]
  set end   [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  return [format "  %10.1f  %-52s  %s" $slack $start $end]
}

# Writes STAGE.rpt, STAGE.txt and STAGE_failing.rpt for the present netlist
# and wires
proc time_stage {stage title} {
  global out_dir poison_from poison_to report_fields

  estimate_parasitics -placement

  set worst    [worst_slack -max]
  set tns      [total_negative_slack -max]
  set failing  [find_timing_paths -path_delay max -slack_max 0 \
                  -group_path_count 1000000 -endpoint_path_count 1]
  set worst_10 [find_timing_paths -path_delay max -group_path_count 10 \
                  -endpoint_path_count 1 -sort_by_slack]
  set poison   [find_timing_paths -path_delay max -from $poison_from -to $poison_to \
                  -group_path_count 1 -endpoint_path_count 1]
  if {[llength $poison] == 0} {
    puts stderr "sta.tcl: no timed path in the poison group"
    exit 1
  }

  set report $out_dir/$stage.rpt
  report_checks -path_delay max -from $poison_from -to $poison_to \
    -fields $report_fields -digits 1                        > $report
  report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
    -fields $report_fields -digits 1                        >> $report

  set listing [open $out_dir/${stage}_failing.rpt w]
  foreach path_end $failing {
    puts $listing [path_row $path_end]
  }
  close $listing

  set summary [open $out_dir/$stage.txt w]
  puts $summary $title
  puts $summary [format "%-22s %d" "cells" [llength [[ord::get_db_block] getInsts]]]
  puts $summary [format "%-22s %.1f" "worst slack" $worst]
  puts $summary [format "%-22s %.1f" "total negative slack" $tns]
  puts $summary [format "%-22s %d" "failing endpoints" [llength $failing]]
  puts $summary [format "%-22s %.1f" "poison group slack" [get_property [lindex $poison 0] slack]]
  puts $summary ""
  puts $summary "Poison group path"
  puts $summary [format "  %10s  %-52s  %s" "slack" "start" "end"]
  puts $summary [path_row [lindex $poison 0]]
  puts $summary ""
  puts $summary "Worst endpoints"
  puts $summary [format "  %10s  %-52s  %s" "slack" "start" "end"]
  foreach path_end $worst_10 {
    puts $summary [path_row $path_end]
  }
  close $summary
}

# =============================================================================
# Placed netlist, then electrical repair
# =============================================================================
time_stage placed "Placed wires, netlist as synthesized, ideal clock"

# Slew, load and fan-out limits and long wires are repaired as any layout
# would, with no sizing for timing, so the logic of the netlist is what is
# timed. Nets of high fan-out are otherwise left with slews of nanoseconds.
# The wire limit also buffers the long nets of macro pins, which break no
# slew or load limit of the macro models.
repair_design -max_wire_length $max_wire
time_stage repaired "Placed wires after electrical repair, ideal clock"
