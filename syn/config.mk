# Poteau-LLC layout of one unit

# Unit and netlist from the layout driver
export PLATFORM            = asap7
export DESIGN_NAME         = $(LAYOUT_TOP)
export DESIGN_NICKNAME     = $(LAYOUT_NAME)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export VERILOG_FILES       = $(LAYOUT_NETLIST)
export SDC_FILE            = $(dir $(DESIGN_CONFIG))pt_llc.sdc

# Corners: setup at the slow one, hold at both
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the wrappers
MACRO_NAMES                = fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 \
                             fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 \
                             fakeregfile_32x46
export ADDITIONAL_LEFS     = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO    = 10 10

# Hard blocks of a hierarchical layout, by the stem of their abstracts. The
# final GDS takes each block's own layout from STEM.gds, so a block cell left
# empty, as for a block taken before its final stage, fails the merge.
LAYOUT_BLOCKS             ?=
export ADDITIONAL_LEFS    += $(addsuffix .lef,$(LAYOUT_BLOCKS))
export WC_LIB_FILES       += $(addsuffix _WC.lib,$(LAYOUT_BLOCKS))
export BC_LIB_FILES       += $(addsuffix _BC.lib,$(LAYOUT_BLOCKS))
export ADDITIONAL_GDS     += $(wildcard $(addsuffix .gds,$(LAYOUT_BLOCKS)))
export GDS_ALLOW_EMPTY     = fake.*
export BLOCK_MASTERS       = $(notdir $(LAYOUT_BLOCKS))

# Floorplan and placement
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       ?= 0.60

ifeq ($(strip $(LAYOUT_BLOCKS)),)
export CORE_UTILIZATION    ?= $(LAYOUT_UTILIZATION)
else

# Size the core for one block in each corner and a channel between the two
# columns, BLOCK_CHANNEL um wide, that holds the logic around the blocks. The
# columns stand BLOCK_GAP um apart inside. Every block has its pins on its east
# edge, and syn/block_place.tcl turns each one's pin edge to the channel. The
# blocks stand a macro halo inside the core edge, as every other macro does.
BLOCK_CHANNEL             ?= 300
BLOCK_GAP                 ?= 20
block_size                := $(shell awk '$$1 == "SIZE" { print $$2, $$4; exit }' \
                               $(firstword $(LAYOUT_BLOCKS)).lef)
block_floorplan           := $(shell echo $(block_size) | awk -v channel=$(BLOCK_CHANNEL) \
                               -v gap=$(BLOCK_GAP) -v margin=$(CORE_MARGIN) \
                               -v halo_x=$(word 1,$(MACRO_PLACE_HALO)) -v halo_y=$(word 2,$(MACRO_PLACE_HALO)) '{ \
                               width = 2 * ($$1 + halo_x) + channel; height = 2 * ($$2 + halo_y) + gap; \
                               printf "%.3f %.3f %.3f %.3f %.3f", width + 2 * margin, \
                               height + 2 * margin, width + margin, height + margin, \
                               margin + halo_x + $$1 }')
export DIE_AREA            = 0 0 $(word 1,$(block_floorplan)) $(word 2,$(block_floorplan))
export CORE_AREA           = $(CORE_MARGIN) $(CORE_MARGIN) $(word 3,$(block_floorplan)) \
                             $(word 4,$(block_floorplan))
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))block_place.tcl

# Put the block's own pins on the channel's ends, at the top and bottom edges
channel_low               := $(word 5,$(block_floorplan))
channel_high              := $(shell echo $(channel_low) $(BLOCK_CHANNEL) | awk '{ printf "%.3f", $$1 + $$2 }')
die_width                 := $(word 1,$(block_floorplan))
block_pins_args            = -exclude left:* -exclude right:* \
                             -exclude top:0-$(channel_low) -exclude top:$(channel_high)-$(die_width) \
                             -exclude bottom:0-$(channel_low) -exclude bottom:$(channel_high)-$(die_width)

# Reach the blocks' M6 supply straps from M7 straps over them
export PDN_TCL             = $(dir $(DESIGN_CONFIG))pdn_blocks.tcl
endif

# Pins on every track, so that units with many ports fit a smaller die
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks $(block_pins_args)

# Put the slice's pins on its east edge only, which faces the channel when the
# block places the slice. They take M4 and M6 at least 0.45 um apart on each,
# which spreads the slice's ports over the whole edge.
ifeq ($(LAYOUT_TOP),pt_slice)
export IO_PLACER_H         = M4 M6
export PLACE_PINS_ARGS     = -min_distance 0.45 \
                             -exclude left:* -exclude top:* -exclude bottom:*

# Place the RAMs in columns with channels for their pins, and the registers of
# the ports at their pins before global placement
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))slice_macros.tcl
export PRE_GLOBAL_PLACE_TCL = $(dir $(DESIGN_CONFIG))boundary_flops.tcl
endif

# Hold margin, so that the fast corner keeps positive slack after routing
export HOLD_SLACK_MARGIN   = 10
export TNS_END_PERCENT     = 100

# Sign-off figures after the final report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl

# Turn macro pin edges toward the core, keep their pins off the M5 tracks and
# block M5 along them after macro placement
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_edges.tcl
