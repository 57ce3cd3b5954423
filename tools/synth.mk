# Synthesis and timing with gatesyn at ASAP7's slow corner (SS, RVT).
# Included from the top Makefile after flow.mk.

SYN_OUT := build/syn
SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS := \
	$(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_SDC := syn/cz.sdc
# The platform's own list of cells kept out of synthesis
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_FLOP_CELLS := ^(DFF|ASYNC_DFF|SDF)
SYN_LATCH_CELLS := ^(DHL|DLL)
# RAM wrappers stay black boxes; they become macros or flops in layout
SYN_BOXES := cz_ram_sp cz_ram_1r1w
SYN_THREADS := $(shell nproc)
SYN_EFFORT := medium
SYN_ROUTER_FLOPS := 14000

# Unit tops; a tile is synthesized as a memory bridge tile, the largest kind
SYN_UNITS := cz_ni cz_reach cz_mem cz_csr cz_home cz_agent cz_tile
SYN_PARAMS_cz_tile := IS_BRIDGE=1

SYN_ENV = SYN_LIBS='$(SYN_LIBS)' SYN_SDC='$(SYN_SDC)' SYN_DONT_USE='$(SYN_DONT_USE)' \
	SYN_BOXES='$(SYN_BOXES)' SYN_THREADS='$(SYN_THREADS)' SYN_EFFORT='$(SYN_EFFORT)' \
	SYN_FLOP_CELLS='$(SYN_FLOP_CELLS)' SYN_LATCH_CELLS='$(SYN_LATCH_CELLS)'
SYN_RUN = $(SYN_ENV) tools/syn_run.sh
syn_unit_run = SYN_PARAMS='$(SYN_PARAMS_$(1))' $(SYN_RUN) $(1) syn/$(1).f $(SYN_OUT)/$(1)

.PHONY: syn-routers syn-unit syn-units synth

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

# The full 8 by 8 design, once its file list exists and lints
synth:
	@test -f rtl/cz_fabric.f || { \
	  echo "SYN NOT RUN cz_fabric: rtl/cz_fabric.f does not exist yet (the agent and home are not integrated)"; \
	  exit 1; }
	@$(MAKE) --no-print-directory lint BUILD=full || { \
	  echo "SYN NOT RUN cz_fabric: the full design does not lint yet"; \
	  exit 1; }
	@$(SYN_RUN) cz_fabric rtl/cz_fabric.f $(SYN_OUT)/cz_fabric

# First layout of the router pair: laypnr under the stock OpenROAD flow,
# from the netlist of syn-routers. A release step, outside per-landing CI.
PNR_OUT := build/pnr
PNR_ROUTERS_NETLIST := $(CURDIR)/$(SYN_OUT)/cz_syn_routers/netlist.v

.PHONY: pnr-routers
pnr-routers:
	@test -f $(PNR_ROUTERS_NETLIST) || { echo "pnr-routers: run make syn-routers first"; exit 1; }
	mkdir -p $(PNR_OUT)/routers
	cd $(PNR_OUT)/routers && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/routers/config.mk \
	  OPENROAD_EXE=$$(command -v laypnr) \
	  POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_floorplan.tcl \
	  SYNTH_NETLIST_FILES=$(PNR_ROUTERS_NETLIST) \
	  NUM_CORES=$(SYN_THREADS)
	WC_LIBS='$(SYN_LIBS)' BC_LIBS='$(subst _SS_,_FF_,$(SYN_LIBS))' \
	  LAYOUT_DIR=$(PNR_OUT)/routers/results/asap7/cz_routers/base \
	  REPORT_DIR=$(PNR_OUT)/routers \
	  sta -no_splash -exit syn/routers/corners.tcl > $(PNR_OUT)/routers/corners.log 2>&1; \
	  status=$$?; grep '^corner' $(PNR_OUT)/routers/corners.log; exit $$status
