# Layout of one synthesized netlist on ASAP7, worst and best corners
#
# The Makefile gives DESIGN_NAME, SYNTH_NETLIST_FILES and WORK_HOME for each
# run. Everything else is common to the small build and the large units.

AFL_PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
AFL_ROOT := $(abspath $(AFL_PNR_DIR)/..)

export PLATFORM = asap7
export SDC_FILE = $(AFL_PNR_DIR)/afl_vpp.sdc
export AFL_SYNTH_SDC = $(AFL_ROOT)/syn/afl_vpp.sdc

# RAM macros
AFL_MACROS := $(notdir $(basename $(wildcard $(AFL_ROOT)/rtl/common/macros/fake*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(AFL_MACROS),$(if $(filter $(macro),$(AFL_TRIMMED_MACROS)),$(AFL_LEF_DIR),$(PLATFORM_DIR)/lef)/$(macro).lef)

# The VDD and VSS stripes of fakeregfile_128x64 reach to 0.024 um of its
# signal pins on M4. Being 0.096 um wide they need 0.072 um, so every wire
# into a pin beside a stripe broke the spacing rule (4,816 of the small
# blender's violations). We read a copy whose stripes stop 0.096 um inside
# either edge, as those of the other register files do. The copy is written
# only when missing or older than the platform's, because the flow takes the
# LEF files as prerequisites of its steps.
AFL_TRIMMED_MACROS = fakeregfile_128x64
AFL_LEF_DIR := $(abspath $(or $(WORK_HOME),.))/lef
AFL_LEF_SOURCE := $(FLOW_HOME)/platforms/$(PLATFORM)/lef/fakeregfile_128x64.lef
AFL_LEF_COPY := $(AFL_LEF_DIR)/fakeregfile_128x64.lef
$(shell mkdir -p $(AFL_LEF_DIR) && { [ $(AFL_LEF_COPY) -nt $(AFL_LEF_SOURCE) ] || \
  { sed 's/RECT 0\.048 \([0-9.]*\) 8\.312 /RECT 0.096 \1 8.264 /' $(AFL_LEF_SOURCE) > $(AFL_LEF_COPY).new && \
    mv $(AFL_LEF_COPY).new $(AFL_LEF_COPY); }; })
export ADDITIONAL_LIBS = $(foreach macro,$(AFL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros are abstracts with no layout of their own, so the merged GDS
# holds them as empty cells
export GDS_ALLOW_EMPTY = fake(ram|regfile).*

# Corners
# The macro Liberty files come after the cells, because the first file read
# sets the time unit and the macros are in nanoseconds. The macros have one
# corner only, so both corners take the same macro timing.
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 45
# The small cache's 43 macros left 104 passages short of tracks at 45 %,
# and its global routing did not converge
ifeq ($(DESIGN_NAME),afl_syn_cache)
export CORE_UTILIZATION = 30
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
# Pins on every track of M4 and M5. The small units have more port bits
# than a die of their area has every second track for (the chroma windows
# have 3,150 pins against 2,972 places).
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
# The front end drives the whole descriptor to the other units, 45,595 pins
# against 26,748 places on M4 and M5 around its die, so its pins also use
# M6 and M7
ifeq ($(DESIGN_NAME),afl_syn_frontend)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

# Timing repair
# Global routing put the output colour's clock tree 60 ps slower than
# extraction did (364 against 304 ps to a matrix register at WC). The hold
# buffers on its configuration inputs were sized for the slower tree, which
# cost 103 ends fed from ports up to 54 ps of setup, while the same inputs
# kept about 50 ps of hold at BC. The repairs keep 80 ps of setup in hand
# to cover the difference.
ifeq ($(DESIGN_NAME),afl_syn_out_color)
export SETUP_SLACK_MARGIN = 80
endif
# The large TNR unit's first layout missed BC hold by 2.2 ps on one path
# from a core register into a write FIFO macro, whose Liberty has one
# corner only. Its hold repair keeps 15 ps in hand.
ifeq ($(DESIGN_NAME),afl_syn_tnr)
export HOLD_SLACK_MARGIN = 15
endif

# Hooks
export POST_SYNTH_TCL = $(AFL_PNR_DIR)/drop_open_ports.tcl
export POST_FINAL_REPORT_TCL = $(AFL_PNR_DIR)/signoff.tcl
