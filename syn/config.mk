export DESIGN_NAME = zam_top
export PLATFORM    = asap7

ZAM_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

# SOURCES
export VERILOG_FILES = $(addprefix $(ZAM_ROOT)/,$(shell sed -e 's/\#.*//' $(ZAM_ROOT)/rtl/zam.f))
export SDC_FILE      = $(ZAM_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
# Units other than zam_top have interface ports, which slang refuses at the
# top of a design unless told to flatten them into plain ports.
export SYNTH_SLANG_ARGS   = --allow-toplevel-iface-ports
export SYNTH_ARGS         = -noabc

# The platform adder map turns every extracted full adder into an FAx1 or
# HAxp5 cell, a ripple of weak cells, so it is left empty to keep the parallel
# prefix adders and let abc size them.
export ADDER_MAP_FILE =

# REGISTER FILE MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2

# HOLD REPAIR
# Hold is repaired to 20 ps above zero after the clock tree and after global
# routing, because the detailed route adds coupling and wire that the global
# route estimate lacks. The barrier unit ended 1.3 ps short at BC without it.
export HOLD_SLACK_MARGIN = 20

# PINS
# A unit listed with a pin pitch of one track places a pin on every track of
# the die edge instead of every second one. Its several thousand ports then
# fit the die of a normal utilization.
ifneq ($(ZAM_PIN_TRACKS),)
export PLACE_PINS_ARGS = -min_distance $(ZAM_PIN_TRACKS) -min_distance_in_tracks
endif

# CLOCK TREE
# Macros and flops are clocked from one tree. The separate macro tree is
# balanced to the flops with delay buffers, which put the register file clock
# pins about 70 ps behind the flops and broke the 50 ps macro hold on write
# data that comes straight from a port.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay
