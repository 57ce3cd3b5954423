# Setup and hold of the routed router pair at the slow and fast corners.
# Reads LAYOUT_DIR (the flow's results), REPORT_DIR, WC_LIBS and BC_LIBS.
# Exits 1 when a slack is negative or a report gives none.

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(LAYOUT_DIR)/6_final.v
link_design cz_syn_routers
read_sdc $::env(LAYOUT_DIR)/6_final.sdc
read_spef $::env(LAYOUT_DIR)/6_final.spef

set failed 0
foreach corner {WC BC} {
  foreach check {max min} {
    set report $::env(REPORT_DIR)/slack_${corner}_${check}.rpt
    report_checks -path_delay $check -scenes $corner -format slack_only -digits 1 > $report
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
}
exit $failed
