# OpenROAD flow configuration for fhd_top on ASAP7
FHD_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
FHD_REDUCED ?= 0
FHD_UNIT ?=

export PLATFORM = asap7
export VERILOG_FILES = $(addprefix $(FHD_ROOT)/,$(shell cat $(FHD_ROOT)/rtl/fhd.f))

# Whole block, or one unit through its flat-port wrapper (FHD_UNIT=res)
ifeq ($(FHD_UNIT),)
export DESIGN_NAME = fhd_top
else
export DESIGN_NAME = fhd_$(FHD_UNIT)_layout
export VERILOG_FILES += $(FHD_ROOT)/syn/fhd_$(FHD_UNIT)_layout.sv
endif
export SDC_FILE = $(FHD_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Map each module on its own, because mapping the flattened design did not finish in over an hour
export SYNTH_HIERARCHICAL = 1

# SRAM macros, and the register file of the allocator's list heads and reserve
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib

# The fakeram macros are abstracts with no layout, so their GDS cells may be empty
export GDS_ALLOW_EMPTY = fake.*

# Keep 20 um channels between macros placed by the macro placer. Every fakeram pin sits on M4
# along one edge (about 520 on the 256x256 tile), and with 2 um halos the placer left pin edges
# 4 um from the next macro. The unit layouts with macros place them by plan instead (below).
export MACRO_PLACE_HALO = 10 10

# Four threads. The detailed router's memory grows with its thread count, and the machine's
# cores and 24 GB are shared with other builds.
export NUM_CORES = 4

# Pins on two layers in each direction. The control unit has about 2,370 ports on an 81 um die,
# which filled 71 percent of the M4 and M5 pin slots and crowded the die edge for the router.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Clock tree over the memory tiles and the flip-flops together (-no_insertion_delay). By default
# the tiles get a tree of their own, balanced against the mean of the flip-flop tree with delay
# buffers. In the result unit that tree drove four or five tiles from each of two buffers over
# about 300 um of wire, and its tiles were clocked up to 290 ps after the flip-flops that drive
# their pins. The fakeram Liberty gives its clock pin no insertion delay, so ignoring insertion
# delay changes no target. The first two arguments are those the flow passes by default, which
# CTS_ARGS replaces. The macro clustering options act only on more than 10 macro sinks, and
# -delay_buffer_derate changed nothing at 0 in this OpenROAD build, so neither is set.
# Leaf clusters of at most 10 sinks within 20 um, because the ASAP7 clock wire (51 ohm/um) and
# the 25 fF tile clock pin make a wider leaf net skew its own sinks by over 100 ps. With the
# flow's choice (20 sinks within 50 um) hold repair after clock tree synthesis in the result
# unit needed 2,742 buffers, with this one 1,656.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay \
                  -sink_clustering_size 10 -sink_clustering_max_diameter 20

# Timing repair runs after clock tree synthesis and after global routing, as the flow does by
# default. Hold at the ports can be judged only once the clock tree exists.
export SKIP_CTS_REPAIR_TIMING = 0
export SKIP_INCREMENTAL_REPAIR = 0

# Raise the buffer limit of timing repair (syn/fhd_repair.tcl)
export PRE_CTS_TCL = $(FHD_ROOT)/syn/fhd_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(FHD_ROOT)/syn/fhd_repair.tcl

# Repair hold to 20 ps rather than to zero, because the last repair runs on global-route
# parasitics and detailed routing can take a few picoseconds back
export HOLD_SLACK_MARGIN = 20

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Reduced-size build for layout, full size for synthesis alone
ifeq ($(FHD_REDUCED),1)
export DESIGN_NICKNAME = fhd_reduced$(if $(FHD_UNIT),_$(FHD_UNIT))
export VERILOG_DEFINES = -D FHD_REDUCED
export PLACE_DENSITY = 0.55

# Clock tree of the units with memory tiles. Branch buffers of the H-tree that fell on a tile were
# moved by the obstruction-aware legalizer to another channel, about 120 um from the buffers they
# drive, and in the ACL lookup unit the flip-flops at the top of the die were clocked up to 300 ps
# after the mean. With -no_obstruction_aware the buffers land on the tiles and detailed placement
# moves each into the nearest channel, at most about 35 um away. BUFx8 and BUFx4 in place of
# BUFx24, and leaf clusters of 20 sinks within 30 um, narrowed the port register spread by a
# further 6 to 19 ps at the fast corner.
FHD_TILE_CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay \
                    -no_obstruction_aware -sink_clustering_size 20 -sink_clustering_max_diameter 30 \
                    -buf_list {BUFx4_ASAP7_75t_R BUFx8_ASAP7_75t_R}

# Floorplans of the units with memory macros, sized around the macros. A die sized by
# utilization over macro and cell area together was 282 um square for the result unit, whose
# 8,300 cells then spread over 52,000 um2 of rows with 10,900 tap cells, and the detailed router
# passed 8 GB at a tenth of its first pass because its work grows with the die area.
# fhd_macro_place.tcl places the macros of each plan, with the core edges on the 2.16 um grid it
# stacks on. The macro placer then finds every macro fixed and only checks that each fits the
# core with its halo, so the halo is the platform's 2 um, which the 168 um columns fit.
ifeq ($(FHD_UNIT),res)
export MACRO_PLACE_HALO = 2 2
export CTS_ARGS = $(FHD_TILE_CTS_ARGS)
# Detailed routing took the last 20 ps of hold margin back at the fast corner here
export HOLD_SLACK_MARGIN = 30
# Two host ways of four 256x256 tiles and the 2048x39 result tile in one row of columns, with
# three 16.2 um channels, a 10.8 um band of rows across the middle and 11 um of rows above the
# macros
export DIE_AREA = 0 0 206.34 194.40
export CORE_AREA = 2.16 2.16 204.18 192.24
export MACRO_PLACEMENT_TCL = $(FHD_ROOT)/syn/fhd_macro_place.tcl
# The left column of macros sits against the core edge, so no pin can reach in from the left
export PLACE_PINS_ARGS = -exclude left:*
else ifeq ($(FHD_UNIT),key)
export MACRO_PLACE_HALO = 2 2
# The 2048x39 root table tile against the right core edge, facing 43 um of rows
export DIE_AREA = 0 0 69.66 183.60
export CORE_AREA = 2.16 2.16 67.50 181.44
export MACRO_PLACEMENT_TCL = $(FHD_ROOT)/syn/fhd_macro_place.tcl
# The tile sits against the right core edge, so no pin can reach in from the right
export PLACE_PINS_ARGS = -exclude right:*
else ifneq ($(filter trie_head trie_tail,$(FHD_UNIT)),)
export MACRO_PLACE_HALO = 2 2
# Two 256x256 tiles per level facing each other across a channel, two levels folded into each
# pair of columns as in the result unit, three pairs, and 11 um of rows at the right for pins
export DIE_AREA = 0 0 263.52 194.40
export CORE_AREA = 2.16 2.16 261.36 192.24
export MACRO_PLACEMENT_TCL = $(FHD_ROOT)/syn/fhd_macro_place.tcl
export PLACE_PINS_ARGS = -exclude left:*
# Tile columns as in the ACL lookup unit
export CTS_ARGS = $(FHD_TILE_CTS_ARGS) -distance_between_buffers 20
else ifeq ($(FHD_UNIT),acl_lookup)
export MACRO_PLACE_HALO = 2 2
# Each ACL bank is two 256x256 tiles side by side in width, folded into one column, and two banks
# face each other across a channel, in two pairs of columns with 11 um of rows at the right
export DIE_AREA = 0 0 180.36 194.40
export CORE_AREA = 2.16 2.16 178.20 192.24
export MACRO_PLACEMENT_TCL = $(FHD_ROOT)/syn/fhd_macro_place.tcl
export PLACE_PINS_ARGS = -exclude left:*
# Buffer the tree wires every 20 um, which took 14 ps off the latest port registers here at the
# slow corner and added 23 ps to those of the result unit
export CTS_ARGS = $(FHD_TILE_CTS_ARGS) -distance_between_buffers 20
else ifneq ($(filter aupd_rows aupd_core,$(FHD_UNIT)),)
# The row store of the ACL update unit and the rest of that unit meet on whole table rows, so the
# parts have 8,195 and 8,089 ports. Dies sized by utilization (about 120 and 67 um) have pin slots
# on M4 to M7 for 95 percent of the row store's ports and too few for the rest. At 190 um the
# ports take 60 and 59 percent of the 13,732 slots (41 percent in the control unit, which routed
# clean), and the cells fill 15 and 4 percent of the core.
export DIE_AREA = 0 0 190.08 190.08
export CORE_AREA = 2.16 2.16 187.92 187.92
# Two threads, because the detailed router of aupd_core passed 15 GB at a fifth of its first
# pass with four
export NUM_CORES = 2
else
export CORE_UTILIZATION = 35
endif
else
export DESIGN_NICKNAME = fhd$(if $(FHD_UNIT),_$(FHD_UNIT))
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.50
endif
