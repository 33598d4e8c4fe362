source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack -corner $corner $min_max]
    set total [sta::total_negative_slack -corner $corner $min_max]
    puts [format "pnr_timing %s %s worst %.2f total %.2f" $corner $check $worst $total]
  }
}

# WORST PATHS
foreach corner $::env(CORNERS) {
  report_checks -path_delay min_max -scenes $corner -fields {fanout cap slew} -digits 1
}

# UNROUTED NETS
# A signal net with two or more pins and no wire in the final database is counted as unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "pnr_timing unrouted $unrouted"
