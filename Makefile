# Aflao-VPP build, lint and test targets
#   make lint   Verilator -Wall and slang on each build
#   make test   the CI rows of the unit and top-level tests (TESTS=regex selects runs)
#   make regress  every row, including those marked regress
#   make elab   each build read whole by synthesis: no latch, loop, undriven or multiply driven net
#   make formal SymbiYosys proofs of dv/formal at small sizes
#   make coverage  line, branch and cover point coverage under Verilator
#   make synth  synthesis and timing at 600 MHz on ASAP7 (outside CI)
#   make pnr    layout of the synthesized netlists on ASAP7, both corners (outside CI)
#   make pnr-report  the layout table from the runs as they stand
#   make gate   the small build's netlist in the top-level testbench (outside CI)
#   make equiv-BUILD-UNIT  a unit's netlist proved equal to its RTL (outside CI)

include tools/tools.mk

BUILDS := large small
VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
# Models are built with one compiler per core. Verilator joins its C++ into one
# file per compile job, so with two jobs the whole top came out as four large files
# and took 20 minutes to build. The runs are short, so -O0 (against Verilator's -Os)
# saves more compile time than the runs lose
CORES := $(shell nproc 2> /dev/null || echo 2)
VERILATOR_CMD ?= $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(CORES) \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
TESTS ?=

export SIM_CMD SIM_RANDOM_INIT VERILATOR_CMD

.PHONY: all lint lint-large lint-small lint-mutant-lines test regress elab regmap clean tools-check mutants synth formal

all: lint test elab

build:
	mkdir -p build

# The lints of both builds run in parallel, up to JOBS at once
JOBS ?=
LINT_JOBS = $(or $(JOBS),$(CORES))
lint: | build
	@$(MAKE) --no-print-directory --output-sync=target -j $(LINT_JOBS) \
	  $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) lint-mutant-lines
	@echo "lint: clean"

# The mutant table's recorded lines still hold their old text
lint-mutant-lines:
	$(PYTHON) dv/mutants/run.py --lines

lint-large lint-small: lint-%: lint-verilator-% lint-slang-%
	@echo "lint $*: clean"

lint-verilator-%: | build
	$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f rtl/afl_vpp_$*.f -f rtl/afl_vpp_macros.f --top-module afl_vpp_top

lint-slang-%: | build
	$(SLANG) -f rtl/afl_vpp_$*.f -f rtl/afl_vpp_macros.f --top afl_vpp_top

test: | build
	$(PYTHON) dv/run_tests.py '$(TESTS)'

# Every row of the test lists, then the mutant proofs that CI leaves out. Both
# run even if the first fails
regress: | build
	@status=0; $(PYTHON) dv/run_tests.py --regress '$(TESTS)' || status=1; \
	  $(if $(TESTS),,$(PYTHON) dv/mutants/run.py --regress "$$(sed -n 's/^\(M[0-9]*\) .*/^\1$$/p' dv/mutants/regress.txt | paste -sd'|')" || status=1;) \
	  exit $$status

elab: $(addprefix elab-,$(BUILDS))

elab-%: | build
	$(call elab_build,$*,rtl/afl_vpp_$*.f)

# Proofs of dv/formal, every task in parallel and the longest first. A failed,
# undecided or timed out task fails the target
FORMAL_RUNS ?= rd_tracker:ids_large rd_tracker:fill_large rd_dma:large \
  job_frontend:large job_frontend:small wr_gather:large wr_gather:small fifo:burst \
  wr_issue:large wr_issue:small
FORMAL_JOBS ?= $(or $(JOBS),$(CORES))
formal: | build
	@mkdir -p build/formal
	@$(PYTHON) dv/formal/order.py $(FORMAL_RUNS) > build/formal/order.txt
	@TMPDIR=/tmp TERM=xterm xargs -n 2 -P $(FORMAL_JOBS) sh dv/formal/prove.sh < build/formal/order.txt

# Register header, specification tables and testbench offsets from the layout table
regmap:
	$(PYTHON) sw/regmap.py

clean:
	rm -rf build

# Line and branch coverage of each build under Verilator, and the cover points,
# on the rows of dv/coverage/rows.txt (TESTS=regex selects rows)
.PHONY: coverage
coverage: | build
	VERILATOR='$(VERILATOR)' $(PYTHON) dv/coverage/run.py '$(TESTS)'

# Deliberate one-line faults of dv/mutants/table.txt, each on a copy, against its test
# (ROWS=regex selects rows by id)
ROWS ?=
mutants: | build
	$(PYTHON) dv/mutants/run.py '$(ROWS)'

# Synthesis at the slow corner of ASAP7, the large build unit by unit behind
# the wrappers in syn/ and the small build whole (unit "top")
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(sort $(wildcard $(SYNTH_LIB_DIR)/fake*.lib))
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SDC = syn/afl_vpp.sdc
# Built once and placed in every copy: the input colour LUT banks hold 112
# copies of one flop array, 56 in the small build
SYNTH_KEEP = $(if $(filter in_color top,$*),afl_ram_nr1w)
# Every partial product keeps its own module, so that the equivalence check can
# prove each multiplier alone and take it as a black box in the unit's proof
SYNTH_KEEP_IN_PLACE = afl_mul
SYNTH_UNITS ?= frontend sched geom planes cache rd_dma unpack resampler in_color blender tnr out_color wr_dma
PNR_LARGE_UNITS ?= sched planes rd_dma wr_dma blender tnr
PNR_SMALL_UNITS ?= $(filter-out $(PNR_LARGE_UNITS),$(SYNTH_UNITS))
# Every unit at the large build's sizes, the units that layout takes at the
# small build's sizes (see below), and the small build whole
SYNTH_RUNS ?= $(addprefix large-,$(SYNTH_UNITS)) $(addprefix small-,$(PNR_SMALL_UNITS)) small-top

synth_build = $(word 2,$(subst -, ,$@))
synth_top = $(if $(filter top,$*),afl_vpp_top,afl_syn_$*)
synth_sources = rtl/afl_vpp_$(synth_build).f $(if $(filter top,$*),,syn/afl_syn_$*.sv)

synth: $(addprefix synth-,$(SYNTH_RUNS))
	@$(PYTHON) syn/report.py $(addprefix build/synth/,$(subst -,/,$(SYNTH_RUNS))) \
	  > build/synth/report.rst; status=$$?; cat build/synth/report.rst; exit $$status

# One rule per build: a pattern rule with two targets would count one recipe
# as making both, so make synth would skip the small run of a unit after its
# large one
synth-large-%: | build
	$(call synth_run,$(synth_top),build/synth/$(synth_build)/$*,$(synth_sources))

synth-small-%: | build
	$(call synth_run,$(synth_top),build/synth/$(synth_build)/$*,$(synth_sources))

# Layout of synthesized netlists on ASAP7 at the worst and best corners, unit
# by unit, after make synth. Units of the large build past 40,000 cells are
# laid out at the small build's sizes, except TNR, which the small build
# lacks, so that synthesis at its sizes removes most of the unit, and the
# blender, which keeps its 64 register files at either size. The small
# build whole (4 million cells) is past what this flow lays out in 24 GB,
# so its units stand for it. PNR_NETLISTS names the folder of synthesis runs.
# The runs go one at a time, each on every core, the largest first
PNR_NETLISTS ?= build/synth
PNR_RUNS ?= small-in_color small-resampler large-tnr small-unpack small-cache small-frontend \
  small-out_color small-geom large-blender large-wr_dma large-planes large-rd_dma large-sched

# Every run is tried, and the report then covers them all, failed ones included
.PHONY: pnr
pnr_missing = $(filter-out $(foreach run,$(PNR_RUNS),$(lastword $(subst -, ,$(run)))),$(SYNTH_UNITS))
# The table of every run in PNR_RUNS; its status is that of the report
pnr_report = $(PYTHON) pnr/report.py $(addprefix build/pnr/,$(subst -,/,$(PNR_RUNS))) > build/pnr/report.rst; \
  status=$$?; cat build/pnr/report.rst
pnr: | build
	@$(if $(pnr_missing),echo "pnr: no layout run for $(pnr_missing)"; exit 1)
	@mkdir -p build/pnr
	@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_RUNS)); runs=$$?; \
	  $(pnr_report); [ $$runs -eq 0 ] && [ $$status -eq 0 ]

# The same table from the runs as they stand, laying nothing out
.PHONY: pnr-report
pnr-report:
	@$(pnr_report); exit $$status

pnr-large-%: | build
	$(call pnr_run,$(synth_top),build/pnr/$(synth_build)/$*,$(PNR_NETLISTS)/$(synth_build)/$*/netlist.v)

pnr-small-%: | build
	$(call pnr_run,$(synth_top),build/pnr/$(synth_build)/$*,$(PNR_NETLISTS)/$(synth_build)/$*/netlist.v)

# Equivalence of a synthesis run's netlist with its RTL, after make synth-BUILD-UNIT
# with SYNTH_STAGES=1. EQUIV_NETLIST names another netlist of the same unit (a routed
# one, say) and EQUIV_NAME a suffix of its run folder
EQUIV_NAME ?=
equiv-large-%: | build
	$(call equiv_run,$(synth_top),build/synth/$(synth_build)/$*,$(synth_sources),build/equiv/$(synth_build)/$*$(EQUIV_NAME:%=-%))

equiv-small-%: | build
	$(call equiv_run,$(synth_top),build/synth/$(synth_build)/$*,$(synth_sources),build/equiv/$(synth_build)/$*$(EQUIV_NAME:%=-%))

# Gate-level runs of the small build's netlist in the top-level testbench, with the
# kit's cell models and the macro models: the short blit and the reset from an unknown
# start. GATE_NETLIST names another netlist of afl_vpp_top (small build)
.PHONY: gate
GATE_NETLIST ?= build/synth/small/top/netlist.v
GATE_CELL_DIR ?= $(PLATFORM_DIR)/verilog/stdcell
GATE_CELL_MODELS = $(sort $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v
GATE_TESTS ?= reset_known blit_row
gate: | build
	@test -f $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing (make synth-small-top)"; exit 1; }
	@mkdir -p build/gate
	@status=0; for test in $(GATE_TESTS); do \
	  start=$$(date +%s); result=FAILED; \
	  $(SIM_CMD) $(GATE_SIM_OPTIONS) -f dv/gate/afl_tb_gate_small.f $(GATE_CELL_MODELS) $(GATE_NETLIST) \
	    --top tb --seed 1 +test=$$test > build/gate/$$test.log 2>&1 && \
	    grep -q "^TEST PASSED $$test" build/gate/$$test.log && result=passed || status=1; \
	  echo "gate $$test: $$result in $$(( $$(date +%s) - start )) s (build/gate/$$test.log)"; \
	done; exit $$status
