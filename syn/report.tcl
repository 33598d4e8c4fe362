source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# CELLS
set cells 0
set macros 0
set macro_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  incr cells
  if {[[$inst getMaster] isBlock]} {
    incr macros
    lappend macro_masters [[$inst getMaster] getName]
  }
}

# The SRAM macros have clocked timing checks, so they are taken out of the register list.
set flop_names {}
foreach flop [all_registers -cells -edge_triggered] {
  if {[lsearch -exact $macro_masters [get_property $flop ref_name]] < 0} {
    lappend flop_names [get_full_name $flop]
  }
}
puts "cells: $cells, of which macros: $macros, flops: [llength $flop_names]"

# CELLS PER UNIT
# The run with SYNTH_HIERARCHICAL=1 keeps every module, so an instance name begins with its unit.
# It reports only this split, because the totals and timing of record come from the flat run.
proc unit_of {name} {
  set path [split [string map {"\\" ""} $name] /]
  expr {[llength $path] > 1 ? [lindex $path 0] : "top"}
}

if {[env_var_equals SYNTH_HIERARCHICAL 1]} {
  set unit_cells [dict create]
  set unit_flops [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    dict incr unit_cells [unit_of [$inst getName]]
  }
  foreach name $flop_names {
    dict incr unit_flops [unit_of $name]
  }
  puts [format "%-18s %8s %8s" unit cells flops]
  foreach unit [lsort [dict keys $unit_cells]] {
    set flops [expr {[dict exists $unit_flops $unit] ? [dict get $unit_flops $unit] : 0}]
    puts [format "%-18s %8d %8d" $unit [dict get $unit_cells $unit] $flops]
  }
  exit
}

report_cell_usage

# SETUP PATHS
# Reset nets are unbuffered before placement, so paths from the reset synchronizers are reported in a
# group of their own, apart from the data paths of clk.
group_path -name reset_fanout -from [get_cells u_*_rst.*]
puts "worst setup paths of clk"
report_checks -path_delay max -path_group clk -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1
puts "worst setup path from a reset synchronizer, for information"
report_checks -path_delay max -path_group reset_fanout -digits 1 -format end

# INTERNAL PATHS
puts "worst register to register setup path"
report_checks -path_delay max -path_group clk -from [all_registers] -to [all_registers] -digits 1 \
  -format end
if {$::env(DESIGN_NAME) eq "gd_codec"} {
  puts "worst setup path into the funnel"
  report_checks -path_delay max -to [get_cells {u_stream_fe.funnel_q*}] -digits 1
  puts "worst setup path into the diagnosis decoder"
  report_checks -path_delay max -to [get_cells {u_diag_decoder.*}] -digits 1 -format end
} elseif {$::env(DESIGN_NAME) eq "gd_mbist"} {
  puts "worst setup path into the redundancy analyzers"
  report_checks -path_delay max -path_group clk -to [get_cells {g_mem*u_bira*}] -digits 1 -format end
  puts "worst setup path from the line-buffer macros"
  report_checks -path_delay max -path_group clk -from [get_cells {g_mem*u_sram.g_macro.u_ram}] -digits 1 \
    -format end
} elseif {$::env(DESIGN_NAME) eq "gd_occ"} {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    if {$name ne "clk"} {
      puts "worst setup path of $name"
      report_checks -path_delay max -path_group $name -fields {fanout cap slew} -digits 1
    }
  }
  puts "worst setup path into the clock gate enables"
  report_checks -path_delay max -to [get_pins {*u_icg/ENA}] -digits 1 -format end
} else {
  puts "worst setup path into the chain inputs"
  report_checks -path_delay max -path_group clk -to [get_cells {u_prpg.*}] -digits 1 -format end
  puts "worst setup path into the compactor and MISR"
  report_checks -path_delay max -path_group clk -to [get_cells {u_misr.*}] -digits 1 -format end
}
