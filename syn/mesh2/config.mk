# 2 by 2 mesh with a 1,024-entry directory per slice, laid out by hierarchy

export PLATFORM = asap7
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))../cz.sdc

include $(dir $(DESIGN_CONFIG))../macros.mk

# Both kinds of tile get the same outline, so the top is a regular grid.
# The two kinds place their link pins apart along the facing edges, so
# links jog along the channels. With 40 um channels global routing of the
# top overflowed there (156% at worst), so they are 64 um.
MESH2_TILE_SIZE = 380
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

# Links, credits and reach vectors sit on the edge of their direction
export IO_CONSTRAINTS = $(dir $(DESIGN_CONFIG))tile_pins.tcl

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
export PDN_TCL = $(dir $(DESIGN_CONFIG))top_pdn.tcl

endif
