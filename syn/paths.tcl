# Worst setup paths of one stage

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(PATHS_ODB) $::env(PATHS_SDC)

# Read extracted parasitics of a routed design
if { [env_var_exists_and_non_empty PATHS_SPEF] } {
  read_spef $::env(RESULTS_DIR)/$::env(PATHS_SPEF)
}

# Leave out reset before placement, in this report only. The flow does not
# buffer rst_n until placement, and its unbuffered fanout hides the data paths.
if { [string match {[12]_*} $::env(PATHS_ODB)] } {
  set_false_path -from [get_ports rst_n]
}

# Report summary
puts "paths: design $::env(DESIGN_NAME) stage $::env(PATHS_ODB)"
puts "paths: instances [llength [get_cells -hierarchical *]]"
report_design_area
report_tns -digits 0

# Report each corner
set failed 0
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [find_timing_paths -corner $corner -path_delay $delay]
    if { [llength $worst] == 0 } {
      puts "paths: corner $corner $check no constrained path"
      continue
    }
    set slack [get_property [lindex $worst 0] slack]
    puts [format "paths: corner %s %s slack %.0f" $corner $check $slack]
    if { $slack < 0 } {
      set failed 1
    }
  }
}

# Count signal nets left without wires in a routed design
if { [env_var_equals PATHS_STRICT 1] } {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  puts "paths: $unrouted unrouted nets"
  if { $unrouted > 0 } {
    set failed 1
  }
}

# List worst endpoints with logic depth
proc list_paths { title path_ends } {
  puts "paths: $title"
  puts [format "%8s %5s  %-60s %s" slack depth startpoint endpoint]
  foreach path_end $path_ends {
    set start [get_property $path_end startpoint]
    set end [get_property $path_end endpoint]
    set cells {}
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      if { ![get_property $pin is_port] } {
        lappend cells [get_full_name [get_cells -of_objects $pin]]
      }
    }
    set depth [llength [lsort -unique $cells]]
    foreach pin [list $start $end] {
      if { ![get_property $pin is_port] } {
        incr depth -1
      }
    }
    puts [format "%8.0f %5d  %-60s %s" [get_property $path_end slack] $depth \
      [get_full_name $start] [get_full_name $end]]
  }
}

# Count endpoints within a tenth of the period
set margin [expr {0.1 * [get_property [get_clocks core_clk] period]}]
set close [find_timing_paths -path_delay max -group_path_count 10000000 -endpoint_path_count 1 \
  -slack_max $margin]
puts [format "paths: %d endpoints under %.0f ps of slack" [llength $close] $margin]

list_paths "all endpoints" [find_timing_paths -path_delay max -group_path_count 20 \
  -endpoint_path_count 1 -unique_paths_to_endpoint]
set registers [all_registers]
list_paths "register to register" [find_timing_paths -path_delay max -group_path_count 20 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -from $registers -to $registers]

# Show the worst paths in full
report_checks -path_delay max -fields {fanout} -digits 0
report_checks -path_delay max -fields {fanout} -digits 0 -from $registers -to $registers

# Fail a sign-off run on negative slack
if { $failed && [env_var_equals PATHS_STRICT 1] } {
  puts "paths: FAIL negative slack or unrouted nets"
  exit 1
}
