# Timing constraints of every synthesized top, in ps and fF

create_clock -name clk -period 2500 [get_ports i_clk]

# Port delays count from a virtual clock of the same period. Layout aligns
# it with the end of the clock tree, because the neighbouring block's
# registers sit behind a tree of the same depth.
create_clock -name clk_ports -period 2500
set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold 10 [get_clocks {clk clk_ports}]

# Mesh ports
# A top that takes the neighbours' reach vectors (a tile, or the reach unit
# alone) meets the next tile at its link, credit and reach ports. The NI has
# link and credit ports of the same names, but they go to its own routers.
proc cz_mesh_ports {} {
  set ports {}
  if {[llength [get_ports -quiet i_nbr_reach]] > 0} {
    foreach name {i_req_link o_req_link i_rsp_link o_rsp_link i_req_credit o_req_credit
        i_rsp_credit o_rsp_credit i_nbr_reach o_reach} {
      lappend ports {*}[get_ports -quiet $name]
    }
  }

  # Every array of the router pair also holds the local port, as entry 0 in
  # the top fifth of its bus, and that entry stays inside the tile.
  foreach name {i_req_in_link o_req_in_credit o_req_out_link i_req_out_credit
      i_rsp_in_link o_rsp_in_credit o_rsp_out_link i_rsp_out_credit} {
    set bits [get_ports -quiet $name]
    set mesh_width [expr {[llength $bits] * 4 / 5}]
    foreach bit $bits {
      if {![regexp {\[([0-9]+)\]$} [get_full_name $bit] -> index]} {
        error "cz.sdc: no bit index in port [get_full_name $bit]"
      }
      if {$index < $mesh_width} {
        lappend ports $bit
      }
    }
  }
  return $ports
}

# Port groups
set mesh_inputs {}
set mesh_outputs {}
foreach port [cz_mesh_ports] {
  if {[get_property $port direction] eq "input"} {
    lappend mesh_inputs $port
  } else {
    lappend mesh_outputs $port
  }
}
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set other_inputs [delete_from_list $data_inputs $mesh_inputs]
set other_outputs [delete_from_list [all_outputs] $mesh_outputs]

# Mesh port budgets
# A cycle between registers of two tiles is 450 ps in the sender (clock to
# output, its skew and about 250 um of wire to the pin), 100 ps in the
# 69.3 um channel, 1,900 ps in the receiver and 50 ps of uncertainty. The
# receiver gets the most because a returned credit reaches the allocators
# in the cycle it arrives. Each tile takes the uncertainty off once more, so
# the output delay is channel and receiver, the input delay sender and
# channel. For hold the sender keeps its value 30 ps past the edge and the
# channel counts as no delay.
if {[llength $mesh_inputs] > 0} {
  set_input_delay -max 550 -clock clk_ports $mesh_inputs
  set_input_delay -min 30 -clock clk_ports $mesh_inputs
}
if {[llength $mesh_outputs] > 0} {
  set_output_delay -max 2000 -clock clk_ports $mesh_outputs
  set_output_delay -min -20 -clock clk_ports $mesh_outputs
}

# Other port budgets
# Every other port is taken to meet a register of the neighbouring block
# 500 ps from the edge. The minimum figures stand for the earliest
# clock-to-output of that register and the hold time of the one that
# receives.
set other_max 500

# A tile's other ports meet the fabric's pins, which keep their own 500 ps,
# or the register block, across the wire of the mesh top. A tile leaves
# that wire 450 ps on each of them, because in the 1,228 um top of the
# 2 by 2 mesh the reset took 423 ps of buffers from the fabric's pin to the
# farthest tile, and the flow places the tile's own pins off the mesh
# stretches, not at the fabric's pins.
set top_wire 450
if {[llength [get_ports -quiet i_nbr_reach]] > 0 && [llength [get_ports -quiet i_l2_req_valid]] > 0} {
  set other_max [expr {$other_max + $top_wire}]
}

set_input_delay -max $other_max -clock clk_ports $other_inputs
set_input_delay -min 50 -clock clk_ports $other_inputs
set_output_delay -max $other_max -clock clk_ports $other_outputs
set_output_delay -min -20 -clock clk_ports $other_outputs

# Drive and load
# Every output drives the channel's wire (69.3 um at 0.173 fF/um) and the
# input of the next tile's port buffer. The driving cell's library is left
# unnamed, so that each corner finds the cell in its own libraries.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 12.5 [all_outputs]

# Static configuration
# These hold still while traffic runs, so no path from them is timed. The
# node number (i_node) is a strap that the fabric ties to constants at each
# tile, so it never toggles. The socket number (i_socket) is a strap of the
# chip and must not change while i_rst_n is high. Boot firmware writes the
# link configuration (link-good and potentially-faulty bits), the live-tile
# mask and the remap table before any traffic and leaves them alone after
# it. A top that lacks one of these ports skips it.
foreach port {i_node i_socket i_link_good i_nbr_pf i_links i_live i_remap} {
  set static [get_ports -quiet $port]
  if {[llength $static] > 0} {
    set_false_path -from $static
  }
}
