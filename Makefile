# Carrizozo-DIR build and test entry points.

BUILD ?= full
ROOT := $(abspath .)
OUT := $(ROOT)/build/$(BUILD)

ifeq ($(BUILD),min)
RTL_F := rtl/cz_fabric_min.f
SIM_DEFINES := +define+CZ_NO_AMO +define+CZ_NO_IOP +define+CZ_NO_FT +define+CZ_NO_SOCK
else
RTL_F := rtl/cz_fabric.f
SIM_DEFINES :=
endif

include tools/flow.mk
include tools/synth.mk

.PHONY: all lint test elab model formal mutants coverage ci clean gls

all: lint test elab

# Verilator -Wall lints each kind of tile and the fabric around a stub tile
# at the shipped mesh size, and slang reads the whole fabric
LINT_K := 8
LINT_OPTIONS := -Wall

lint:
	LINT_OPTIONS="$(LINT_OPTIONS)" dv/lint.sh $(RTL_F) $(OUT)/lint $(LINT_K)

test:
	BUILD=$(BUILD) TEST_OUT=$(OUT)/test SIM_DEFINES="$(SIM_DEFINES)" dv/run_tests.sh

elab:
	$(ELAB_CMD)

model:
	model/run.sh

formal:
	formal/run.sh

mutants:
	dv/mutants/run.sh

coverage:
	dv/coverage.sh

ci:
	dv/ci_checks.sh

# Netlist test of the 2 by 2 mesh from X, a release step beside the layout
# and outside CI. It takes the netlists of the layout's synthesis step: the
# fabric with the tiles as boxes and one netlist per kind of tile. That step
# runs again when a netlist is missing or older than an RTL file, a file
# list, the constraints or the synthesis scripts. The figures of every
# netlist are checked again before the test, because a synthesis that
# misses the clock still leaves its netlist behind.
GLS_KINDS := $(foreach spec,$(MESH2_KINDS),$(firstword $(subst :, ,$(spec))))
GLS_NETLISTS := $(MESH2_SYN)/fabric/netlist.v $(foreach kind,$(GLS_KINDS),$(MESH2_SYN)/tile_$(kind)/netlist.v)
GLS_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_SEED ?= 36
GLS_ARGS := +test=random_mix +bp_all +amo_pct=10 +ops=400 +lines=6 +max_out=16 \
	+cover=req_L2_GETS,req_L2_GETM,req_L2_AMO,amo_result,dma_read_incr,dma_write_incr,dma_write_applied
GLS_RTL := $(shell sed -e 's,//.*,,' rtl/cz_fabric.f)

$(GLS_NETLISTS) &: $(GLS_RTL) rtl/cz_fabric.f syn/cz_tile.f syn/cz.sdc tools/synth.mk tools/synth.tcl \
		tools/syn_run.sh tools/pnr.mk tools/pnr_mesh2.sh
	$(MAKE) --no-print-directory pnr-mesh2 MESH2_STEPS=synth

gls: $(GLS_NETLISTS)
	@failed=0; \
	$(SYN_CHECK) cz_fabric $(MESH2_SYN)/fabric || failed=1; \
	for kind in $(GLS_KINDS); do \
	  $(SYN_CHECK) cz_tile $(MESH2_SYN)/tile_$$kind || failed=1; \
	done; \
	test $$failed -eq 0
	$(GLS_RUN) $(MESH2_SYN) $(GLS_CELLS) build/gls $(GLS_SEED) $(GLS_ARGS)

clean:
	rm -rf build
