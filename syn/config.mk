# OpenROAD flow configuration for every Loimaa-MC block

export PLATFORM            = asap7
export DESIGN_NAME        ?= lmc_top
export DESIGN_NICKNAME    ?= $(DESIGN_NAME)
export LMC_ROOT           := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Sources, top parameters and the macro mapping of the RAM wrapper
export VERILOG_FILES       = $(addprefix $(LMC_ROOT)/,$(shell grep -v '^\s*\#' $(LMC_ROOT)/rtl/lmc.f))
export VERILOG_INCLUDE_DIRS = $(LMC_ROOT)/rtl
export VERILOG_DEFINES     = -DLMC_ASAP7_MACROS
export VERILOG_TOP_PARAMS ?=
export SDC_FILE            = $(LMC_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ABC_CLOCK_PERIOD_IN_PS = 3000

# Keep the units of the top, and the stages of the scheduler, apart so that abc
# maps them one at a time. A flat full-size top spent over 1.5 hours in abc, and
# a flat full-size scheduler over 1.5 hours.
ifneq ($(filter lmc_top lmc_scheduler,$(DESIGN_NAME)),)
export SYNTH_HIERARCHICAL ?= 1
endif

# Keep to a share of the machine
export NUM_CORES          ?= 2

# Register-file macros of the data buffers
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# Slow and fast corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE     :=

# Repair hold with a margin, because detailed-route parasitics can take a
# picosecond from the slack that repair leaves after clock tree synthesis
export HOLD_SLACK_MARGIN   = 15

# Repair setup with a margin of 60 ps in the address map, the slot engine's slices
# and read control, the queue's entry arrays and fill unit, and the bank policy. In
# the address map the worst paths, from the scrub and copy requests into the output
# register, lose 40 to 55 ps from global route to detailed route.
ifneq ($(filter lmc_addr_map lmc_queue_fill lmc_queue_rd_entries lmc_queue_wr_entries lmc_sched_policy lmc_slot_ring lmc_slot_read_control lmc_slot_read_slice,$(DESIGN_NAME)),)
export SETUP_SLACK_MARGIN  = 60
endif

# Floorplan. The layout script lowers the utilization of pin-bound units.
export CORE_UTILIZATION   ?= 40
export PLACE_DENSITY      ?= 0.60

# Place the pins of the fill unit and of the read entry array one routing track apart
# instead of two, so that their dies, which are sized for their port bits, shrink.
# On dies for two tracks per pin the fill unit's cells filled 7 % of the core and its
# detailed route with six threads grew past 21 GB, and the read entry array missed
# setup by 70 ps at global route on registered outputs that crossed the die.
ifneq ($(filter lmc_queue_fill lmc_queue_rd_entries,$(DESIGN_NAME)),)
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
endif

# Spread the cells of the bank policy over most of its die. Its pairwise matrices
# give it far more wire per cell than any other unit, and the placer packs cells to
# the placement density whatever the die size, so a larger die alone left over
# 80,000 detailed-route violations after the first pass, most of them on M2 to M4.
ifeq ($(DESIGN_NAME),lmc_sched_policy)
export PLACE_DENSITY       = 0.35
endif

# Place the feedthrough pins of the PHY interface in pairs. About 1,260 of its 3,607
# port bits pass from an input straight to an output (the write and read lanes and
# the command fields), and the floorplan removes their buffers, so the pin placer
# had nothing that tied the two pins together. They lay 50 to 110 um apart on a
# 96 um die, about 1,260 wires crossed it with no cell between them, and detailed
# route grew past 5 GB. The die stays sized from the pin count.
ifeq ($(DESIGN_NAME),lmc_phy_if)
export IO_CONSTRAINTS      = $(LMC_ROOT)/syn/io_feedthrough.tcl
endif

# Repair the hold of the PHY interface without a margin. Its feedthrough bits have
# no cell between the pins, so each meets the output hold margin by its wire delay
# alone (about 6 ps), which routing only lengthens, and a repair margin would put a
# buffer on each of them until the resizer stops at its buffer limit.
ifeq ($(DESIGN_NAME),lmc_phy_if)
export HOLD_SLACK_MARGIN   = 0
endif
