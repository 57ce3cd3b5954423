# Timing of the fabric netlist with the tiles as cells of their timing
# models, run as: laypnr -exit tools/syn_top.tcl  with SYN_LIBS, SYN_SDC,
# TOP_NETLIST, TOP_MODELS, TOP_LEFS and TOP_OUT in the environment. The
# tiles' LEFs hold pins only, for the link.
foreach name {SYN_LIBS SYN_SDC TOP_NETLIST TOP_MODELS TOP_LEFS TOP_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "syn_top.tcl: $name is not set"
  }
}
foreach lef $::env(TOP_LEFS) {
  read_lef $lef
}
foreach lib [concat $::env(SYN_LIBS) $::env(TOP_MODELS)] {
  read_liberty $lib
}
read_verilog $::env(TOP_NETLIST)
link_design cz_fabric
read_sdc $::env(SYN_SDC)

if {[info exists ::env(SYN_DONT_USE)]} {
  foreach pattern $::env(SYN_DONT_USE) {
    set_dont_use [get_lib_cells $pattern]
  }
}

# Synthesis leaves the buffering of nets with many readers to layout. The
# register block's broadcast reaches every tile, so it is buffered here by
# fanout before it is timed.
set_max_fanout 8 [current_design]
repair_design -pre_placement

set tiles [get_cells -filter "ref_name =~ cz_tile*"]
if {[llength $tiles] == 0} {
  error "syn_top.tcl: no tile cells in the netlist"
}
set csr_regs {}
foreach reg [all_registers -cells] {
  if {[string match "u_csr*" [get_full_name $reg]]} {
    lappend csr_regs $reg
  }
}
if {[llength $csr_regs] == 0} {
  error "syn_top.tcl: no register of the register block in the netlist"
}

# One line per group of paths, then the paths themselves. The search gives
# one path per clock in the order of the clocks, so we sort by slack to
# get the worst first, which may lie in the port clock's group.
proc slack_of {args} {
  set paths [find_timing_paths -path_delay max -sort_by_slack {*}$args]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}
set report [open $::env(TOP_OUT) w]
puts $report "tiles [llength $tiles]"
puts $report "slack all [slack_of]"
puts $report "slack tile_to_tile [slack_of -from $tiles -to $tiles]"
puts $report "slack csr_to_tile [slack_of -from $csr_regs -to $tiles]"
puts $report "slack tile_to_csr [slack_of -from $tiles -to $csr_regs]"
puts $report "slack tile_to_port [slack_of -from $tiles -to [all_outputs]]"
close $report
report_checks -path_delay max -group_path_count 5 -digits 1
report_checks -path_delay max -from $tiles -to $tiles -digits 1
report_checks -path_delay max -from $csr_regs -to $tiles -digits 1
report_checks -path_delay max -from $tiles -to $csr_regs -digits 1
report_checks -path_delay max -from $tiles -to [all_outputs] -digits 1
