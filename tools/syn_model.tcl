# Liberty timing model of one synthesized block, run as:
#   laypnr -exit tools/syn_model.tcl  with SYN_LIBS, SYN_SDC, MODEL_NETLIST,
#   MODEL_TOP, MODEL_CELL and MODEL_OUT in the environment
foreach name {SYN_LIBS SYN_SDC MODEL_NETLIST MODEL_TOP MODEL_CELL MODEL_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "syn_model.tcl: $name is not set"
  }
}
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(MODEL_NETLIST)
link_design $::env(MODEL_TOP)
read_sdc $::env(SYN_SDC)

# Boundary figures of the block as built, before the model stands for it
puts "model $::env(MODEL_CELL): worst setup slack [format %.1f [worst_slack -max]] ps"
write_timing_model -cell_name $::env(MODEL_CELL) $::env(MODEL_OUT)
