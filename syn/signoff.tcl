# SIGNOFF FIGURES
# Runs at the end of the final report, on the extracted parasitics, and writes one figure a line to
# signoff.txt for syn.mk to check.
set signoff [open $::env(REPORTS_DIR)/signoff.txt w]

# Slacks are written unrounded, so that the check sees the sign of a slack of a fraction of a ps. A
# corner with no timed path reads about 1e42, which the check refuses.
foreach corner $::env(CORNERS) {
  puts $signoff "setup_slack_$corner [sta::worst_slack -max -corner $corner]"
  puts $signoff "setup_tns_$corner [format %.1f [sta::total_negative_slack -max -corner $corner]]"
  puts $signoff "hold_slack_$corner [sta::worst_slack -min -corner $corner]"
  puts $signoff "hold_tns_$corner [format %.1f [sta::total_negative_slack -min -corner $corner]]"
}

# CONSTRAINTS
# check_setup names every register without a clock, unconstrained endpoint, combinational loop and
# port without a delay, and prints nothing for a clean design. Its lines are kept in
# signoff_constraints.txt and counted.
sta::redirect_string_begin
check_setup -verbose
set findings [sta::redirect_string_end]
set handle [open $::env(REPORTS_DIR)/signoff_constraints.txt w]
puts -nonewline $handle $findings
close $handle
puts $signoff "constraint_findings [llength [regexp -all -inline -line {^\S.*$} $findings]]"

# Every port but the clock's needs its own minimum and maximum delay. The constraints in force are
# written out, one line for each port and bound, and the ports that lack either are counted.
set sdc_copy $::env(REPORTS_DIR)/signoff_ports.sdc
write_sdc -no_timestamp $sdc_copy
set handle [open $sdc_copy r]
foreach {line direction bound port} [regexp -all -inline -line \
    {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{?([^\{\}]+?)\}?\]$} [read $handle]] {
  set port_bound($direction,$bound,$port) 1
}
close $handle
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set ports_without_bounds 0
foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {$name in $clock_ports} {
      continue
    }
    if {![info exists port_bound($direction,min,$name)] || ![info exists port_bound($direction,max,$name)]} {
      incr ports_without_bounds
    }
  }
}
puts $signoff "ports_without_min_max $ports_without_bounds"

# ROUTING
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $signoff "signal_nets $signal_nets"
puts $signoff "unrouted_nets $unrouted_nets"

# The router writes one "violation type" entry for each violation it leaves.
set drc_count 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set handle [open $drc_report r]
  set drc_count [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
} else {
  set drc_count missing
}
puts $signoff "route_drc $drc_count"

puts $signoff "instances [llength [[ord::get_db_block] getInsts]]"
puts $signoff "cell_area_um2 [format %.1f [expr {[rsz::design_area] * 1e12}]]"
close $signoff

# FAILING ENDPOINTS
# Every failing endpoint at each corner, then the worst setup path at the slow corner and the
# worst hold path at the fast one in full.
sta::redirect_file_begin $::env(REPORTS_DIR)/signoff_paths.txt
foreach corner $::env(CORNERS) {
  puts "setup, corner $corner"
  report_checks -path_delay max -corner $corner -group_path_count 50 -format end -slack_max 0
  puts "hold, corner $corner"
  report_checks -path_delay min -corner $corner -group_path_count 50 -format end -slack_max 0
}
report_checks -path_delay max -corner WC -fields {fanout cap slew}
report_checks -path_delay min -corner BC -fields {fanout cap slew}
sta::redirect_file_end
