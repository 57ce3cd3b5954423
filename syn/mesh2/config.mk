# 2 by 2 mesh with a 1,024-entry directory per slice

export PLATFORM = asap7
export DESIGN_NAME = cz_fabric
export DESIGN_NICKNAME = cz_mesh2

export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))../cz.sdc

include $(dir $(DESIGN_CONFIG))../macros.mk
