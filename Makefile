# Carrizozo-DIR build and test entry points.

BUILD ?= full
ROOT := $(abspath .)
OUT := $(ROOT)/build/$(BUILD)

ifeq ($(BUILD),min)
RTL_F := rtl/cz_fabric_min.f
SIM_DEFINES := +define+CZ_NO_AMO +define+CZ_NO_IOP +define+CZ_NO_FT
else
RTL_F := rtl/cz_fabric.f
SIM_DEFINES :=
endif

include tools/flow.mk
include tools/synth.mk

.PHONY: all lint test elab model formal mutants coverage ci clean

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

clean:
	rm -rf build
