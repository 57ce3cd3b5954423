# Memory bridge tile with its RAM macros

export PLATFORM = asap7
export DESIGN_NAME = cz_tile
export DESIGN_NICKNAME = cz_tile

export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))../cz.sdc

include $(dir $(DESIGN_CONFIG))../macros.mk

# The units stay modules of their own through layout, so that each can be
# checked alone against its RTL
export OPENROAD_HIERARCHICAL = 1

# Pin edges of the macros go between the M5 straps, and cells keep 4 um off
# the pin columns of the fakeregfile_128x64 macros, as in the mesh tiles
export MACRO_PIN_KEEPOUT = 4
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))../pnr_macros.tcl

# Hold is repaired after the port delays follow the tree at each corner
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))../pnr_ports.tcl
