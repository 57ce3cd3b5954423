# 2 by 2 mesh with a 1,024-entry directory per slice, laid out by hierarchy

export PLATFORM = asap7
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))../cz.sdc

include $(dir $(DESIGN_CONFIG))../macros.mk

# Every kind of tile gets the same outline, so the top is a regular grid.
# The size holds the node K-1 tile at about 50% before repair. Channels of
# 64 um leave 69.5 um between facing pins once the tiles snap to the grid
# of the top.
MESH2_TILE_SIZE = 518
MESH2_CHANNEL = 64

# One kind of tile, under the cell name (MESH2_TILE) of the mesh top's netlist
ifneq ($(MESH2_TILE),)

export DESIGN_NAME = $(MESH2_TILE)
export DESIGN_NICKNAME = cz_mesh2_$(MESH2_KIND)

export CORE_UTILIZATION =
export DIE_AREA = 0 0 $(MESH2_TILE_SIZE) $(MESH2_TILE_SIZE)
export CORE_AREA = 2 2 $(shell echo $$(($(MESH2_TILE_SIZE) - 2))) $(shell echo $$(($(MESH2_TILE_SIZE) - 2)))

# Signal routing stops at M6, so that the mesh top can run its supply
# straps on M7 across the tiles.
export MAX_ROUTING_LAYER = M6

# Mesh pins face their partners in the neighbouring tile, and the other
# pins keep off their stretches of edge
export IO_CONSTRAINTS = $(dir $(DESIGN_CONFIG))tile_pins.tcl
export PRE_IO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))tile_pin_room.tcl

# The units stay modules of their own through layout, so that each can be
# checked alone against its RTL
export OPENROAD_HIERARCHICAL = 1

# Pin edges of the macros go between the M5 straps, and a fakeregfile_128x64
# whose pins face another column is mirrored
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))../pnr_macros.tcl

# Macros keep off a ring along the die edge, where the ports come in, and
# 10 um apart, and cells keep 4 um off the pin columns of the
# fakeregfile_128x64 macros. In the node K-1 tile the flow put the proxy
# agent's four such macros against the south edge among the L2 and link
# pins, and detailed routing left 1,081 violations at their pin columns.
# With the ring alone the flow packed the macros 2 um apart, pins facing
# the back of the next one.
export MACRO_PLACE_HALO = 5 5
MESH2_MACRO_RING = 25
export RTLMP_FENCE_LX = $(MESH2_MACRO_RING)
export RTLMP_FENCE_LY = $(MESH2_MACRO_RING)
export RTLMP_FENCE_UX = $(shell echo $$(($(MESH2_TILE_SIZE) - $(MESH2_MACRO_RING))))
export RTLMP_FENCE_UY = $(shell echo $$(($(MESH2_TILE_SIZE) - $(MESH2_MACRO_RING))))
export MACRO_PIN_KEEPOUT = 4

# Repair aims past zero, because sign-off finds port paths slower and hold
# paths faster than the layout's own timing. With 40 ps and 10 ps the bridge
# and socket tile still missed by 0.6 ps on a returned credit at the slow
# corner and by 1.4 ps of hold on o_mem_w at the fast one.
export SETUP_SLACK_MARGIN = 60
export HOLD_SLACK_MARGIN = 20

# Mesh top, with the routed tiles from MESH2_TILE_LEFS, MESH2_TILE_WC_LIBS,
# MESH2_TILE_BC_LIBS and MESH2_TILE_GDS
else

export DESIGN_NAME = cz_fabric
export DESIGN_NICKNAME = cz_mesh2

# The tiles replace the RAM macros, which they hold inside
export ADDITIONAL_LEFS = $(MESH2_TILE_LEFS)
export ADDITIONAL_LIBS = $(MESH2_TILE_WC_LIBS)
export ADDITIONAL_GDS = $(MESH2_TILE_GDS)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(MESH2_TILE_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(MESH2_TILE_BC_LIBS)

# Tiles in a 2 by 2 grid with channels between them and around them
MESH2_DIE = $(shell echo $$((2 * $(MESH2_TILE_SIZE) + 3 * $(MESH2_CHANNEL))))
export MESH2_TILE_SIZE MESH2_CHANNEL
export CORE_UTILIZATION =
export DIE_AREA = 0 0 $(MESH2_DIE) $(MESH2_DIE)
export CORE_AREA = 2 2 $(shell echo $$(($(MESH2_DIE) - 2))) $(shell echo $$(($(MESH2_DIE) - 2)))
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))tile_place.tcl
export PORT_REF_SKIP_CELLS = cz_tile__*
export PDN_TCL = $(dir $(DESIGN_CONFIG))top_pdn.tcl

endif

# Hold is repaired after the port delays follow the tree at each corner. In
# the top the register block's tree is balanced against the tiles' own
# trees, so its registers stand for the tiles' registers there.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))../pnr_ports.tcl
