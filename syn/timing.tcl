source $::env(SCRIPTS_DIR)/load.tcl

# post-synthesis runs time the netlist against syn/constraint.sdc itself,
# layout runs the routed design with its extracted parasitics
set final [expr {[info exists ::env(HG_FINAL)] && $::env(HG_FINAL)}]
if {$final} {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set report $::env(REPORTS_DIR)/hg_timing_final.rpt
} else {
  load_design 1_2_yosys.v 1_2_yosys.sdc
  set report $::env(REPORTS_DIR)/hg_timing_synth.rpt
}

proc hg_summary {label} {
  set lines {}
  foreach corner $::env(CORNERS) {
    foreach check {max min} {
      set slack [sta::worst_slack -corner $corner -$check]
      set tns [sta::total_negative_slack -corner $corner -$check]
      lappend lines [format "%-3s %-5s %-9s worst %9.1f ps  total %11.1f ps" $corner \
        [expr {$check eq "max" ? "setup" : "hold"}] $label $slack $tns]
    }
  }

  # register to register, apart from the budgets given to the ports
  set paths [sta::find_timing_paths -from [all_registers -clock_pins] \
    -to [all_registers -data_pins] -path_delay max -corner WC -group_path_count 1]
  foreach path $paths {
    lappend lines [format "WC  internal %-9s worst %9.1f ps  %s -> %s" $label \
      [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
  return $lines
}

# Synthesis leaves high-fanout nets (macro address and data pins, selects)
# unbuffered, so the netlist is also timed after pre-placement buffering.
set summary [hg_summary [expr {$final ? "routed" : "netlist"}]]
if {!$final} {
  repair_design -pre_placement
  lappend summary {*}[hg_summary buffered]
}
# clocks as constrained
foreach clock [all_clocks] {
  lappend summary [format "clock %-5s period %7.1f ps" [get_name $clock] \
    [get_property $clock period]]
}

# a signal net with two or more pins and no wire is unrouted
if {$final} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  lappend summary "unrouted nets $unrouted"
}

set handle [open $report w]
puts $handle "design $::env(DESIGN_NAME)"
puts $handle [join $summary "\n"]
puts $handle "port constraints"
close $handle
check_setup -verbose -no_input_delay -no_output_delay -no_clock >> $report
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count 3 \
    -format full -fields {fanout cap slew} -digits 1 >> $report
  report_checks -corner $corner -path_delay min -group_path_count 1 \
    -format full -fields {fanout cap slew} -digits 1 >> $report
}
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -corner WC -path_delay max -format full -fields {fanout cap slew} -digits 1 >> $report
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $report

puts [join $summary "\n"]
