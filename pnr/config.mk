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
# The input colour unit registers about 8,700 configuration bits straight
# from its ports, and each needs most of the clock tree's insertion delay as
# hold padding (about 20 buffers). At 45 % and a density of 0.6 the first
# layout put 202,838 hold buffers in and still missed hold by 55 ps after the
# clock tree, because the rows beside those registers were full. The
# resampler's first layout stopped on the same kind of hold ends, 15,520 of
# them behind its stream and table inputs. A larger die and a lower density
# leave the padding room there.
AFL_PORT_HOLD_DESIGNS = afl_syn_in_color afl_syn_resampler
ifneq ($(filter $(DESIGN_NAME),$(AFL_PORT_HOLD_DESIGNS)),)
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.50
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

# Cells
# The platform keeps every cell under drive strength 1 out, the hold buffers
# HB1xp67 to HB4xp67 among them, so hold repair pads with BUFx2, about 30 ps
# at the slow corner. HB4xp67 gives about 75 ps for 1.4 times the area. The
# input colour unit and the resampler take them for their padding from the
# ports; the other small cells stay out, and the clock trees are built from
# the same buffers and inverters as before.
ifneq ($(filter $(DESIGN_NAME),$(AFL_PORT_HOLD_DESIGNS)),)
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp2*_ASAP7* *xp33_ASAP7* *xp5_ASAP7* \
  *xp75_ASAP7* AOI31xp67_ASAP7* OAI31xp67_ASAP7* INVxp67_ASAP7* NAND2xp67_ASAP7* \
  NOR2xp67_ASAP7* SDF* ICG*
export CTS_BUF_LIST = $(addsuffix _ASAP7_75t_R,$(addprefix BUFx,2 3 4 4f 5 6f 8 10 12 12f 16f 24) \
  $(addprefix INVx,1 2 3 4 5 6 8 11 13) $(addprefix CKINVDCx,5p33 6p67 8 9p33 10 11 12 14 16 20))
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
# The small cache's configuration inputs reached the way streams through
# about 1,300 ps of logic, and their short paths wanted hold padding in
# front of the same registers: its layouts put 13 to 14 hold buffers before
# streams_q and missed setup at WC by 48 ps and, keeping 80 ps in hand, by
# 0.2 ps. The way counter now registers the slot fields first; the repairs
# still keep setup in hand as for output colour.
ifeq ($(DESIGN_NAME),afl_syn_cache)
export SETUP_SLACK_MARGIN = 80
endif
# The input colour unit's second layout met setup by 62 ps after global
# routing and missed it by 31 ps after detailed routing, on the output ready
# port's path through its hold padding into the output register, and missed
# BC hold by 1.6 ps into a FIFO macro. Its repairs keep 120 ps of setup and,
# as for TNR, 15 ps of hold in hand.
# The resampler's second layout missed WC hold by 4.6 ps from a coefficient
# register file, and its output ready port has the same kind of path as the
# input colour unit's, so it keeps the same margins.
ifneq ($(filter $(DESIGN_NAME),$(AFL_PORT_HOLD_DESIGNS)),)
export SETUP_SLACK_MARGIN = 120
export HOLD_SLACK_MARGIN = 15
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
