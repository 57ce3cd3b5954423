# Layout settings shared by the designs that hold RAM macros

# RAM macros
export RAM_MACROS = fakeram7_256x256 fakeram_256x64 fakeregfile_64x64 fakeregfile_128x64
# The fakeregfile_128x64 abstract of the kit lets its M4 supply pins run to
# 0.048 um from the pin edge, outside its own M4 blockage, and 0.024 um
# from the ends of its signal pins. A via dropped onto a signal pin then
# reaches within 0.013 um of them, and detailed routing left hundreds of
# violations at these pin columns (about a thousand in the node K-1 tile of
# the 2 by 2 mesh, 618 in the memory bridge tile). So the designs read a
# copy of the abstract, written at each run, whose supply pins start at the
# blockage, 0.1 um in. The macro has no drawn view, so nothing else changes.
REGFILE_LEF = $(CURDIR)/fakeregfile_128x64_supply_inside.lef
$(shell awk '/^  PIN (VDD|VSS)$$/ {supply = 1} /^  END (VDD|VSS)$$/ {supply = 0} \
  supply && /RECT 0\.048 / {sub(/RECT 0\.048 /, "RECT 0.100 ")} {print}' \
  $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef >$(REGFILE_LEF))
export ADDITIONAL_LEFS = $(filter-out %/fakeregfile_128x64.lef,$(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)) \
  $(REGFILE_LEF)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The slow corner is the primary one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.62
