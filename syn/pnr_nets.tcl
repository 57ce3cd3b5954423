# Unrouted signal nets of a final DEF, run as
#   openroad -no_init -exit syn/pnr_nets.tcl
# with LEFS (technology first) and DEF in the environment. Prints one line,
# "nets N unrouted M".

foreach lef $::env(LEFS) {
  read_lef $lef
}
read_def $::env(DEF)

set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "unrouted net [$net getName]"
    }
  }
}
puts "nets $nets unrouted $unrouted"
