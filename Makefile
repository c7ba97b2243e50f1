# Aflao-VPP build, lint and test targets
#   make lint   Verilator -Wall and slang on each build
#   make test   unit and top-level tests (TESTS=regex selects runs)
#   make elab   each build read whole by synthesis: no latch, loop, undriven or multiply driven net

include tools/tools.mk

BUILDS := large small
VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
VERILATOR_CMD ?= $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2
TESTS ?=

export SIM_CMD SIM_RANDOM_INIT VERILATOR_CMD

.PHONY: all lint test elab regmap clean tools-check mutants

all: lint test elab

build:
	mkdir -p build

lint: $(addprefix lint-,$(BUILDS))

lint-%: | build
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f rtl/afl_vpp_$*.f -f rtl/afl_vpp_macros.f --top-module afl_vpp_top
	$(SLANG) -f rtl/afl_vpp_$*.f -f rtl/afl_vpp_macros.f --top afl_vpp_top
	@echo "lint $*: clean"

test: | build
	$(PYTHON) dv/run_tests.py '$(TESTS)'

elab: $(addprefix elab-,$(BUILDS))

elab-%: | build
	$(call elab_build,$*,rtl/afl_vpp_$*.f)

# Register header, specification tables and testbench offsets from the layout table
regmap:
	$(PYTHON) sw/regmap.py

clean:
	rm -rf build

# Deliberate one-line faults of dv/mutants/table.txt, each on a copy, against its test
mutants: | build
	$(PYTHON) dv/mutants/run.py
