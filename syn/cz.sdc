# Timing constraints of every synthesized top, in ps

create_clock -name clk -period 2500 [get_ports i_clk]

# Port delays count from a virtual clock of the same period. Layout aligns
# it with the end of the clock tree, because the neighbouring block's
# registers sit behind a tree of the same depth.
create_clock -name clk_ports -period 2500
set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold 10 [get_clocks {clk clk_ports}]

# Port budgets
# Every port is taken to meet a register of the neighbouring block 500 ps
# from the edge. The minimum figures stand for the earliest clock-to-output
# of that register and the hold time of the one that receives.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max 500 -clock clk_ports $data_inputs
set_input_delay -min 50 -clock clk_ports $data_inputs
set_output_delay -max 500 -clock clk_ports [all_outputs]
set_output_delay -min -20 -clock clk_ports [all_outputs]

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
