# ----------------------------------------------------------------------------
# config.mk
# OpenROAD flow configuration for ASAP7
# ----------------------------------------------------------------------------

SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM        = asap7
export DESIGN          ?= lgh_lsu
export DESIGN_NAME     = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)

SYN_FILELIST           := $(SYN_ROOT)/rtl/lgh_lsu.f
SYN_SOURCES            := $(addprefix $(SYN_ROOT)/,$(shell sed -e 's://.*::' -e '/^[[:space:]]*$$/d' $(SYN_FILELIST)))

# A unit run reads only the listed files that exist, because the list names
# every unit of the block and some may not be written yet. A missing file that
# the unit needs still fails in the frontend.
ifeq ($(DESIGN),lgh_lsu)
export VERILOG_FILES   = $(SYN_SOURCES)
else
export VERILOG_FILES   = $(wildcard $(SYN_SOURCES))
endif

export VERILOG_DEFINES = -D SYNTHESIS $(addprefix -D ,$(SIZE_DEFINES))
export SDC_FILE        = $(SYN_ROOT)/syn/constraints.sdc

# The data cache refers its port delays to the clock at its flops
ifeq ($(DESIGN),lgh_dcache)
export SDC_FILE        = $(SYN_ROOT)/syn/lgh_dcache.sdc
endif

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Every unit is mapped by ABC on its own. Flattened, the block reaches ABC as
# one network of about 500,000 generic gates, and the speed script did not
# finish on it in 90 minutes. The largest unit (lgh_lq) has 85,000.
export SYNTH_HIERARCHICAL = 1

# The area script of ABC maps the update pipe to the same critical delay as
# the speed script (1,098 ps against 1,101 ps in the ABC estimate) in a fifth
# of the time, which keeps the whole block within the hour on a shared
# machine. Timing is repaired after placement in any case.
export ABC_AREA           = 1

# An empty adder map skips full-adder extraction, and the platform default is
# not applied.
export ADDER_MAP_FILE     :=

# ----------------------------------------------------------------------------
# Macros and corners
# ----------------------------------------------------------------------------

export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY    = fake.*

# The platform models the RAM macro at the typical corner alone, so its delay,
# transition, setup and hold tables are scaled for each corner. The factor is
# the ratio to typical of a flop-to-flop stage of the platform's RVT cells:
# DFFHQNx1 clock to QN (40 ps slew, 5.76 fF), BUFx2 (40 ps, 11.52 fF) and the
# DFFHQNx1 setup of a rising D (40 ps on both pins), averaged over rise and
# fall. The stage takes 142.1 ps at TT, 207.7 ps at SS and 101.4 ps at FF,
# and the ratios are rounded away from 1.
MACRO_DERATE_WC           = 1.47
MACRO_DERATE_BC           = 0.71
MACRO_LIB_DIR             = $(abspath $(or $(WORK_HOME),.)/macros)

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(MACRO_LIB_DIR)/fakeregfile_64x64_WC.lib
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(MACRO_LIB_DIR)/fakeregfile_64x64_BC.lib

.PHONY: macro-libs
macro-libs: $(MACRO_LIB_DIR)/fakeregfile_64x64_WC.lib $(MACRO_LIB_DIR)/fakeregfile_64x64_BC.lib

$(MACRO_LIB_DIR)/fakeregfile_64x64_%.lib: $(SYN_ROOT)/syn/scale_lib.py $(SYN_ROOT)/syn/config.mk
	mkdir -p $(@D)
	python3 $< $(ADDITIONAL_LIBS) $(MACRO_DERATE_$*) $@

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.60
export MACRO_PLACE_HALO   = 2 2

# Hold is repaired to 10 ps past the check after clock tree synthesis and
# global routing, because detailed routing moves the slack by a few ps. The
# register block ended at -2.1 ps at the slow corner when repaired to zero.
export HOLD_SLACK_MARGIN  = 10

# The update pipe is laid out module by module, and four of its modules have
# more port bits than pin slots at two tracks apart on the edge of their core.
# Their pins are placed one track apart.
ifneq ($(filter lgh_update_pipe_%,$(DESIGN)),)
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks
endif

# Three quarters of the data cache area is RAM macros, each with 208 signal
# pins on one 28 um edge and obstructions on M1 to M4. At 40% utilization and
# a 2 um halo the macros were packed 4 um apart. At 30% and 3 um, global
# routing still found 5,673 congested gcells after five rounds, four fifths of
# them horizontal and beside the macro block at the left edge, where only M6
# crosses the macros. The cells are spread further and M8 and M9 are opened
# for routing, after which global routing ends without overflow.
ifeq ($(DESIGN),lgh_dcache)
export CORE_UTILIZATION   = 30
export MACRO_PLACE_HALO   = 3 3
export PLACE_DENSITY      = 0.45
export MAX_ROUTING_LAYER  = M9
endif

# Global placement of the data cache skips the routability rounds. On the
# first floorplan they ran for over 20 minutes and 30 rounds without bringing
# the estimated congestion below 1.36.
ifeq ($(DESIGN),lgh_dcache)
export GPL_ROUTABILITY_DRIVEN = 0
endif

# The clock tree of the data cache is built without dummy loads. A dummy load
# placed between the macro rows found no free site in detailed placement.
#
# The RAM clock pins are also kept in the tree of the flops. By default they
# get a tree of their own, and with 49 clusters spread over 200 um that tree
# stops after two levels, where one buffer drives up to 14 leaf buffers across
# a 100 um square. Its far macros were clocked up to 520 ps after the flops.
# In one tree, small clusters (10 sinks within 12 um) keep two macros at most
# on a leaf.
ifeq ($(DESIGN),lgh_dcache)
export CTS_ARGS           = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load \
                            -no_insertion_delay -sink_clustering_size 10 \
                            -sink_clustering_max_diameter 12
endif

# ----------------------------------------------------------------------------
# Machine
# ----------------------------------------------------------------------------

export NUM_CORES          = 2
