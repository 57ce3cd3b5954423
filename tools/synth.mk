# Synthesis and timing with gatesyn at ASAP7's slow corner (SS, RVT).
# Included from the top Makefile after flow.mk.

SYN_OUT := build/syn
SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
# RAM macros behind the wrappers. They come last because the first library
# sets the time unit, and the kit gives them one timing table, not a corner.
SYN_MACROS := fakeram7_256x256 fakeram_256x64 fakeregfile_64x64 fakeregfile_128x64
SYN_MACRO_LIBS := $(foreach macro,$(SYN_MACROS),$(SYN_LIB_DIR)/$(macro).lib)
SYN_LIBS := \
	$(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(SYN_MACRO_LIBS)
SYN_SDC := syn/cz.sdc
SYN_LEF_DIR := $(FLOW_HOME)/platforms/asap7/lef
SYN_LEFS := $(SYN_LEF_DIR)/asap7_tech_1x_201209.lef $(SYN_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef
# The platform's own list of cells kept out of synthesis
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_FLOP_CELLS := ^(DFF|ASYNC_DFF|SDF)
SYN_LATCH_CELLS := ^(DHL|DLL)
SYN_MACRO_CELLS := ^(fakeram|fakeregfile)
SYN_BOXES :=
# The build machine is shared: at most 4 threads
SYN_THREADS := $(shell n=$$(nproc); echo $$((n < 4 ? n : 4)))
SYN_EFFORT := medium
SYN_ROUTER_FLOPS := 14000
# Modules kept apart in the netlist (the tile's layout keeps its units)
SYN_KEEP ?=
# Set to 1 for the stages that equivalence checking reads (layout sets it)
SYN_STAGES ?=

# Unit tops; the tile top is a memory bridge tile (make synth builds every kind)
SYN_UNITS := cz_ni cz_reach cz_mem cz_csr cz_home cz_agent cz_amo cz_iop cz_sock_agent cz_sock_home \
	cz_tile
SYN_PARAMS_cz_tile := IS_BRIDGE=1

SYN_ENV = SYN_LIBS='$(SYN_LIBS)' SYN_SDC='$(SYN_SDC)' SYN_DONT_USE='$(SYN_DONT_USE)' \
	SYN_STAGES='$(SYN_STAGES)' SYN_KEEP='$(SYN_KEEP)' \
	SYN_BOXES='$(SYN_BOXES)' SYN_THREADS='$(SYN_THREADS)' SYN_EFFORT='$(SYN_EFFORT)' \
	SYN_FLOP_CELLS='$(SYN_FLOP_CELLS)' SYN_LATCH_CELLS='$(SYN_LATCH_CELLS)' \
	SYN_MACRO_CELLS='$(SYN_MACRO_CELLS)'
SYN_RUN = $(SYN_ENV) tools/syn_run.sh
# Checks the figures of a finished run again, from its reports
SYN_CHECK = $(SYN_ENV) tools/syn_figures.sh
syn_unit_run = SYN_PARAMS='$(SYN_PARAMS_$(1))' $(SYN_RUN) $(1) syn/$(1).f $(SYN_OUT)/$(1)

.PHONY: syn-routers syn-unit syn-units syn-mesh2 synth

# One tile's two routers against the flip-flop budget
syn-routers:
	@$(SYN_RUN) cz_syn_routers syn/cz_syn_routers.f $(SYN_OUT)/cz_syn_routers $(SYN_ROUTER_FLOPS)

# One unit top; a unit whose sources are missing is reported as not run
syn-unit:
	@test -n "$(UNIT)" || { echo "syn-unit: give UNIT=name, one of $(SYN_UNITS)"; exit 1; }
	@$(call syn_unit_run,$(UNIT))

syn-units:
	@passed=0; failed=0; not_run=0; \
	tally() { \
	  case $$1 in \
	    0) passed=$$((passed + 1)) ;; \
	    3) not_run=$$((not_run + 1)) ;; \
	    *) failed=$$((failed + 1)) ;; \
	  esac; }; \
	$(foreach unit,$(SYN_UNITS),$(call syn_unit_run,$(unit)); tally $$?;) \
	echo "syn: $$passed passed, $$failed failed, $$not_run not run"; \
	test $$failed -eq 0 -a $$not_run -eq 0

# The 2 by 2 mesh flat, with a 1,024-entry directory per slice. The layout
# and the netlist test take the mesh by hierarchy instead, because a flat
# build times every tile again with wires estimated over the whole mesh.
syn-mesh2:
	@SYN_PARAMS='K=2 DIR_SETS=64' $(SYN_RUN) cz_fabric rtl/cz_fabric.f $(SYN_OUT)/cz_mesh2

# The full 8 by 8 design by hierarchy: each kind of tile once, then the
# fabric with the tiles as cells of their timing models
SYN_TILE_KINDS := plain:IS_BRIDGE=0,IS_IO=0,IS_SOCK=0 bridge:IS_BRIDGE=1,IS_IO=0,IS_SOCK=0 \
	io:IS_BRIDGE=0,IS_IO=1,IS_SOCK=0 sock:IS_BRIDGE=0,IS_IO=0,IS_SOCK=1

synth:
	@$(SYN_ENV) SYN_LEFS='$(SYN_LEFS)' SYN_TILE_KINDS='$(SYN_TILE_KINDS)' \
	  tools/syn_fabric.sh $(SYN_OUT)/cz_fabric

include tools/pnr.mk
