# Commands of the simulator, synthesis and equivalence tools, used by the Makefile.
# Nothing outside tools/ names these tools.

# The run ends at the Nth error, so a checker that fires on every clock writes a short log
SIM_ERROR_LIMIT ?= 20
# One thread per run: the runner already runs one row per core, and the simulator's own
# threads took a third more processor time for the same wall clock (perf_4layer, load 20)
SIM_CMD ?= poppy sim --threads 1 --build-threads 1 --cache $(abspath build/sim_cache) --stop-after-errors $(SIM_ERROR_LIMIT)
SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module afl_vpp_top
# A netlist runs from X with the cell models' functions alone (no specify paths or timing checks)
GATE_SIM_OPTIONS ?= -nospecify
ELAB_CMD ?= gatesyn lint --rules chip --no-latches
ELAB_MACRO_MODELS = $(wildcard rtl/common/macros/*.sv)

# elab_build(build, list): the whole design read by synthesis, no latch,
# loop, undriven or multiply driven net
define elab_build
	$(ELAB_CMD) --top afl_vpp_top \
	  $(addprefix --ours ,$(ELAB_MACRO_MODELS)) -f $(2) > build/elab_$(1).log 2>&1 || \
	  { cat build/elab_$(1).log; exit 1; }
	@grep -v '^generated-by' build/elab_$(1).log || true
	@echo "elab $(1): clean"
endef

# tools-check: every tool the CI targets need is installed
TOOLS_NEEDED = poppy gatesyn verilator slang python3 eqy yosys bitwuzla
tools-check:
	@for tool in $(TOOLS_NEEDED); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@echo "tools: all present"

# synth_run(top, folder, sources): synthesis of one top with SYNTH_LIBS
# (cells first, macros last), SYNTH_DONT_USE, SYNTH_SDC, SYNTH_KEEP and
# SYNTH_KEEP_IN_PLACE; the folder gets
# the netlist, the log and summary.txt for the report, and with SYNTH_STAGES=1 the
# inner stages for the equivalence checker in stages/
SYNTH_CMD ?= gatesyn tools/synth.tcl
# make synth and make pnr run one job at a time, so each takes every core
SYNTH_THREADS ?= $(CORES)
SYNTH_STAGES ?=
define synth_run
	@mkdir -p $(2)
	@TMPDIR=/tmp SYN_TOP='$(1)' SYN_OUT='$(2)' SYN_SOURCES='$(3)' SYN_LIBS='$(SYNTH_LIBS)' \
	  SYN_DONT_USE='$(SYNTH_DONT_USE)' SYN_SDC='$(SYNTH_SDC)' SYN_KEEP='$(SYNTH_KEEP)' \
	  SYN_KEEP_IN_PLACE='$(SYNTH_KEEP_IN_PLACE)' SYN_THREADS='$(SYNTH_THREADS)' \
	  SYN_STAGES='$(if $(SYNTH_STAGES),$(2)/stages)' \
	  $(SYNTH_CMD) > $(2)/synth.log 2>&1 || { tail -n 20 $(2)/synth.log; exit 1; }
	@$(PYTHON) tools/synth_estimate.py $(2)
	@echo "synth $(1): slack $$(sed -n 's/^estimate_ps //p' $(2)/summary.txt) ps"
endef

# pnr_run(top, folder, netlist): the layout flow of OpenROAD-flow-scripts on one
# netlist, with laypnr as its OpenROAD, and its report. The first call copies the
# netlist and the constraints in; later calls name both copies with -o, because
# the flow would otherwise start again from synthesis on every call. wall.txt
# keeps the wall clock of the call that wrote the final report.
PNR_EXE ?= $(shell command -v laypnr)
PNR_CORES ?= $(CORES)
pnr_results = $(abspath $(2))/results/asap7/$(1)/base
pnr_reports = $(abspath $(2))/reports/asap7/$(1)/base
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/config.mk) \
  WORK_HOME=$(abspath $(2)) DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(3)) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)
#
# The stage databases of a run take 15 to 35 GB for the units past 700,000
# cells, so once the flow has finished they are removed, and the run keeps its
# reports, logs, final netlist, constraints and GDS. The next call lays the
# unit out again. PNR_KEEP_STAGES=1 keeps them.
PNR_KEEP_STAGES ?=
pnr_stage_files = $(addprefix $(pnr_results)/,*.odb *.def *.spef route.guide 6_1_merged.gds)
define pnr_run
	@test -f $(3) || { echo "pnr: no netlist $(3); run synthesis first"; exit 1; }
	@mkdir -p $(2)
	@start=$$(date +%s); \
	if [ ! -f $(pnr_results)/1_2_yosys.v ] || [ $(3) -nt $(pnr_results)/1_2_yosys.v ]; then \
	  $(pnr_flow) synth > $(2)/flow.log 2>&1 || { tail -n 30 $(2)/flow.log; exit 1; }; \
	fi; \
	$(pnr_flow) -o $(pnr_results)/1_2_yosys.v -o $(pnr_results)/1_2_yosys.sdc finish \
	  >> $(2)/flow.log 2>&1 || { tail -n 30 $(2)/flow.log; exit 1; }; \
	if [ ! -f $(2)/wall.txt ] || [ $(pnr_reports)/6_signoff.rpt -nt $(2)/wall.txt ]; then \
	  echo "wall_s $$(( $$(date +%s) - start ))" > $(2)/wall.txt; \
	fi
	@$(if $(PNR_KEEP_STAGES),true,rm -f $(pnr_stage_files))
	@$(PYTHON) pnr/report.py $(2)
endef

# equiv_run(top, synthesis folder, sources, run folder): the netlist of a synthesis run
# (or EQUIV_NETLIST, such as a routed one) proved equal to its RTL, with the run's
# stages as hints where it has them; anything but a proof fails. Each kept module of
# EQUIV_BOXES is proved alone first, within EQUIV_BOX_BUDGET_S, and is a black box in
# the unit's proof
EQUIV_CMD ?= $(PYTHON) tools/equiv.py
EQUIV_BUDGET_S ?= 1800
EQUIV_THREADS ?= 2
EQUIV_NETLIST ?=
EQUIV_IGNORED_CELLS ?=
EQUIV_GOLDEN_X ?= auto
EQUIV_BOXES ?= $(SYNTH_KEEP_IN_PLACE)
EQUIV_BOX_BUDGET_S ?= 300
# The surface cache's proof peaked at 10.3 GB and the geometry's passed 9 GB on a
# shared machine that then ran out of memory, so a run stops at this many GB
EQUIV_MEMORY_GB ?= 6
# The reset and the ticks it is held, for units where the proof finds no relation between
# the registers without it (empty: none named)
EQUIV_RESET ?=
EQUIV_RESET_CYCLES ?= 2
define equiv_run
	@$(EQUIV_CMD) --top '$(1)' --netlist '$(or $(EQUIV_NETLIST),$(2)/netlist.v)' --stages $(2)/stages \
	  --out $(4) --budget $(EQUIV_BUDGET_S) --threads $(EQUIV_THREADS) --golden-x $(EQUIV_GOLDEN_X) \
	  --memory-gb $(EQUIV_MEMORY_GB) $(addprefix --box ,$(EQUIV_BOXES)) --box-budget $(EQUIV_BOX_BUDGET_S) \
	  $(if $(EQUIV_RESET),$(addprefix --reset ,$(EQUIV_RESET)) --reset-cycles $(EQUIV_RESET_CYCLES)) \
	  $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --ignore-cell ,$(EQUIV_IGNORED_CELLS)) $(3)
endef
