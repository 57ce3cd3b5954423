# Sign-off timing of one routed design at one corner, run as
#   sta -no_splash -exit syn/corners.tcl
# with CORNER, LIBS, DESIGN, LAYOUT_DIR (the flow's results), SDC and
# REPORT_DIR in the environment, and optionally REPORT_SCRIPTS. Exits 1 when
# a slack is negative or a report gives none.

foreach name {CORNER LIBS DESIGN LAYOUT_DIR SDC REPORT_DIR} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "corners.tcl: $name is not set"
    exit 1
  }
}
set corner $::env(CORNER)
set report_dir $::env(REPORT_DIR)

foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(LAYOUT_DIR)/6_final.v
link_design $::env(DESIGN)
read_sdc $::env(SDC)
set_propagated_clock [get_clocks clk]
read_spef $::env(LAYOUT_DIR)/6_final.spef

# Port clock latency
# The neighbouring block's registers sit behind a tree like ours at the
# same corner, so the port clock takes the earliest and latest arrival of
# the real clock at our registers at this corner. One window over both
# corners would launch inputs and capture outputs about 110 ps off.
# A laid-out block in the design (a tile of the mesh top) has its own tree
# behind its clock pin, which its timing model gives as its clock tree
# path. That is counted too, so the window reaches the block's registers
# and not only its pin.
sta::redirect_string_begin
report_clock_latency -clocks clk -include_internal_latency -digits 1
set latency_text [sta::redirect_string_end]
set early ""
set late ""
set in_rise 0
foreach line [split $latency_text "\n"] {
  if {[string match "rise -> rise*" [string trim $line]]} {
    set in_rise 1
  } elseif {$in_rise && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $line -> early late]} {
    break
  }
}
if {$early eq "" || $late eq ""} {
  puts "corner $corner: no clock latency of clk in the report"
  puts $latency_text
  exit 1
}
set_clock_latency -source -early $early [get_clocks clk_ports]
set_clock_latency -source -late $late [get_clocks clk_ports]
puts "corner $corner latency: port clock from $early to $late ps"

# Worst slack per check
set failed 0
foreach check {max min} {
  set report $report_dir/slack_${corner}_${check}.rpt
  report_checks -path_delay $check -format slack_only -digits 1 > $report
  report_checks -path_delay $check -group_path_count 5 -digits 1 > $report_dir/paths_${corner}_${check}.rpt
  set channel [open $report r]
  set lines [split [read $channel] "\n"]
  close $channel

  # One line per path group: name, slack
  set worst ""
  foreach line $lines {
    if {[regexp {^(\S+)\s+(-?[0-9]+\.[0-9]+)$} $line -> group slack]} {
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  if {$worst eq ""} {
    puts "corner $corner $check: no slack in $report"
    set failed 1
  } else {
    puts "corner $corner $check: worst slack $worst ps"
    if {$worst < 0} {
      set failed 1
    }
  }
}

# Further reports
# Each script named in REPORT_SCRIPTS reads the design as timed above and
# writes a report of its own. The verdict stays on the checks above, but a
# script that stops fails the corner, because its report is then missing.
if {[info exists ::env(REPORT_SCRIPTS)]} {
  foreach script $::env(REPORT_SCRIPTS) {
    if {[catch {source $script} message]} {
      puts "corner $corner: [file tail $script] stopped: $message"
      set failed 1
    }
  }
}
exit $failed
