# Routed unit checks at both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time with the extracted parasitics and the built clock tree
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set parasitics extracted
} else {
  estimate_parasitics -global_routing
  set parasitics global_route
}
set_propagated_clock [all_clocks]

set rpt $::env(REPORTS_DIR)/sk_layout.rpt
file delete $rpt
proc sk_section {rpt name} {
  set out [open $rpt a]
  puts $out "### $name"
  close $out
}
proc sk_value {rpt name value} {
  set out [open $rpt a]
  puts $out "$name $value"
  close $out
}

sk_section $rpt summary
sk_value $rpt parasitics $parasitics

# Count macros and measure the core
set block [ord::get_db_block]
set macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
set dbu [$block getDefUnits]
set core [$block getCoreArea]
sk_value $rpt macros $macros
sk_value $rpt core_area_um2 [format %.1f [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]]
sk_value $rpt design_area_um2 [sta::format_area [rsz::design_area] 1]
sk_value $rpt utilization_percent [format %.1f [expr {[rsz::utilization] * 100}]]

# Count signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
sk_value $rpt unrouted_nets $unrouted

# List inputs without a delay and endpoints without a check
sk_section $rpt constraints
check_setup -verbose -no_input_delay -unconstrained_endpoints >> $rpt

# Report setup and hold at each corner
foreach corner $::env(CORNERS) {
  puts "pnr sta: $corner corner"
  sk_section $rpt "setup_worst $corner"
  report_checks -scenes $corner -path_delay max -group_path_count 1 -endpoint_path_count 1 \
    -format end -digits 3 >> $rpt
  sk_section $rpt "setup_failing $corner"
  report_checks -scenes $corner -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0 -format end -digits 3 >> $rpt
  sk_section $rpt "hold_worst $corner"
  report_checks -scenes $corner -path_delay min -group_path_count 1 -endpoint_path_count 1 \
    -format end -digits 3 >> $rpt
  sk_section $rpt "hold_failing $corner"
  report_checks -scenes $corner -path_delay min -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0 -format end -digits 3 >> $rpt
  sk_section $rpt "power $corner"
  report_power -scene $corner >> $rpt
}

# Keep the worst setup path of the slow corner for reading
sk_section $rpt worst_path
report_checks -scenes [lindex $::env(CORNERS) 0] -path_delay max -fields {fanout} -digits 3 >> $rpt
sk_section $rpt end
