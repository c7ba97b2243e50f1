# Commands of the simulator, synthesis and equivalence tools, used by the Makefile.
# Nothing outside tools/ names these tools.

SIM_CMD ?= poppy sim --cache $(abspath build/sim_cache)
SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module afl_vpp_top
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
TOOLS_NEEDED = poppy gatesyn verilator slang python3
tools-check:
	@for tool in $(TOOLS_NEEDED); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@echo "tools: all present"
