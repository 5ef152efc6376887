# ==============================================================================
# config.mk : OpenROAD flow settings shared by every unit
# ==============================================================================

export PLATFORM        = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell grep -v -e '^\s*//' -e '^\s*-f ' $(RTL_DIR)/$(DESIGN_NAME).f))
export SDC_FILE      = $(SYN_DIR)/constraint.sdc

# ==============================================================================
# Reduced sizes for unit layout
# ==============================================================================

ifeq ($(DESIGN_NAME),inr_bank)
export VERILOG_TOP_PARAMS = NUM_SLOTS 64
endif
ifeq ($(DESIGN_NAME),inr_alu)
export VERILOG_TOP_PARAMS = NUM_LANES 4
endif

# The netlist simulations take inr_top with 64 slots and four-beat egress
# windows, because Icarus needs about 10 kB per cell to compile a netlist
ifeq ($(DESIGN_NAME)$(TOP_SIZE),inr_topreduced)
export VERILOG_TOP_PARAMS = SLOT_COUNT 64 WINDOW_BEATS 4
endif

# Four beats, the fewest that the window allows, leave one place per bank
ifeq ($(DESIGN_NAME),inr_egress_window)
export VERILOG_TOP_PARAMS = WINDOW_BEATS 4
endif

# ==============================================================================
# Units laid out by submodule
# ==============================================================================

# inr_ingress is laid out as inr_ingress_parse, inr_ingress_align and
# inr_ingress_release, each from a list of its own.
# inr_xbar is laid out as inr_xbar_slice, whose default width is that of each
# of its five equal slices. inr_xbar only wires the slices together.
# inr_egress is laid out from inr_egress_window, inr_egress_pack,
# inr_egress_ctx, inr_egress_pending and inr_egress_done_queue, each from a
# list of its own, and then assembled in two levels of hard blocks below.

# ==============================================================================
# Hard blocks
# ==============================================================================

# Each block is taken from the abstract that its own layout leaves beside its
# results: a LEF, a Liberty model per corner and the GDS. HARD_BLOCKS set
# empty in the environment synthesizes either unit whole.
ifeq ($(DESIGN_NAME),inr_egress_port)
HARD_BLOCKS ?= inr_egress_window inr_egress_pack inr_egress_ctx
endif
ifeq ($(DESIGN_NAME),inr_egress)
HARD_BLOCKS ?= inr_egress_port inr_egress_pending inr_egress_done_queue
endif

# The blocks below the port were laid out with a four-beat window
ifneq ($(HARD_BLOCKS),)
export VERILOG_TOP_PARAMS = WINDOW_BEATS 4
endif

BLOCK_HOME    ?= $(abspath $(WORK_HOME)/..)
BLOCK_RESULTS  = $(foreach block,$(HARD_BLOCKS),$(BLOCK_HOME)/$(block)/results/$(PLATFORM)/$(block)/base/$(block))
BLOCK_LEFS     = $(addsuffix .lef,$(BLOCK_RESULTS))
BLOCK_WC_LIBS  = $(addsuffix _WC.lib,$(BLOCK_RESULTS))
BLOCK_BC_LIBS  = $(addsuffix _BC.lib,$(BLOCK_RESULTS))
BLOCK_MISSING  = $(filter-out $(wildcard $(BLOCK_LEFS) $(BLOCK_WC_LIBS) $(BLOCK_BC_LIBS)), \
                   $(BLOCK_LEFS) $(BLOCK_WC_LIBS) $(BLOCK_BC_LIBS))
ifneq ($(BLOCK_MISSING),)
$(error $(DESIGN_NAME) needs the abstracts of its blocks, and these are missing: $(BLOCK_MISSING))
endif

# The blocks' models are kept out of synthesis, which takes each block as a
# black box from its RTL. The slang front end gives such an instance every
# parameter and generate index of the module's body, and the hierarchy check
# fails on those that a Liberty cell of the same name lacks. The netlist
# reader rejects them too, so they are removed after the check.
export SYNTH_BLACKBOXES = $(HARD_BLOCKS)
ifneq ($(HARD_BLOCKS),)
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/hard_blocks.tcl
endif

# A block without its GDS fails the final merge
export ADDITIONAL_GDS = $(foreach result,$(BLOCK_RESULTS),$(dir $(result))6_final.gds)

# ==============================================================================
# Register-file macros behind inr_ram_1r1w
# ==============================================================================

REGFILES     := 128x64 64x64 32x46
REGFILE_LIBS  = $(foreach macro,$(REGFILES),$(PLATFORM_DIR)/lib/NLDM/fakeregfile_$(macro).lib)

export ADDITIONAL_LEFS = $(foreach macro,$(REGFILES),$(PLATFORM_DIR)/lef/fakeregfile_$(macro).lef) $(BLOCK_LEFS)
export ADDITIONAL_LIBS = $(REGFILE_LIBS)

# ==============================================================================
# Units kept as modules in the full design
# ==============================================================================

# The front end names every instance's module after its path, and these
# names let the slack report count cells by unit
ifeq ($(DESIGN_NAME),inr_top)
export SYNTH_KEEP_MODULES = \
  $(foreach index,0 1 2 3,inr_ingress$$inr_top.g_ingress[$(index)].u_ingress) \
  $(foreach index,0 1 2 3,inr_bank$$inr_top.g_bank[$(index)].u_bank) \
  $(foreach index,0 1 2 3,inr_alu$$inr_top.g_bank[$(index)].u_alu) \
  $(foreach unit,xbar ctx slot track egress retx fault csr,inr_$(unit)$$inr_top.u_$(unit))
endif

# ==============================================================================
# Synthesis
# ==============================================================================

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# The area script mapped inr_xbar, before it was built from slices, to the
# same slack within 6 ps in half the time of the speed script, which spent
# 2 h 6 min on the full design
export ABC_AREA           = 1
export ADDER_MAP_FILE     =

# ==============================================================================
# Corners
# ==============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(REGFILE_LIBS) $(BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(REGFILE_LIBS) $(BLOCK_BC_LIBS)

# ==============================================================================
# Floorplan and placement
# ==============================================================================

export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.55
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# Nothing is repaired after detailed routing, and the extracted parasitics
# moved an output padded to a hold slack of zero 2.5 ps below it at BC, so
# hold is repaired to 20 ps
export HOLD_SLACK_MARGIN = 20

ifeq ($(DESIGN_NAME),inr_bank)
# The macro placer spread the word RAM over the core and left long wires
# from a macro to its row multiplexer, so syn/bank_macros.tcl places the
# macros as an array instead, with each column's rows stacked, on a die
# sized for that array. The macro placer then finds every macro fixed.
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 340.32 422.4
export CORE_AREA           = 2.16 2.16 338.16 420.24
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/bank_macros.tcl
export MACRO_PLACE_HALO    = 6 4
# The macros block M1 to M4, which leaves only M6 to carry the word buses
# across a macro row, so M8 and M9 are opened for routing. They have no
# resistance or capacitance before extraction, and the final timing is
# taken from the extracted parasitics.
export MAX_ROUTING_LAYER = M9
endif

# At 40% global routing of the context table overflowed around its 32
# macros, which take most of the core, so it gets the bank's channels and
# layers. Macros take most of the area of the payload queue and the pending
# sends as well, so both get the same. The slot table and the timer wheel
# left thousands of router violations around their macros at 40%, so they
# get the same too.
ifneq ($(filter inr_ctx inr_ingress_align inr_egress_pending inr_slot inr_retx,$(DESIGN_NAME)),)
export CORE_UTILIZATION  = 25
export MACRO_PLACE_HALO  = 6 4
export MAX_ROUTING_LAYER = M9
endif

# ==============================================================================
# Pins
# ==============================================================================

# The window's 9,458 port bits need more places than the die edge holds at
# the default of two tracks apart on M4 and M5, so pins may sit on every
# track of M4 to M7. Its core is grown as well, because it has few cells for
# that many pins and they need room to fan in.
ifeq ($(DESIGN_NAME),inr_egress_window)
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

ifeq ($(DESIGN_NAME),inr_egress_window)
export CORE_UTILIZATION = 25
endif

# ==============================================================================
# Units assembled from hard blocks
# ==============================================================================

# The blocks bring their power on M6 stripes, which the block grid of the
# platform joins to the stripes of the parent. That grid puts a ring around
# the core, which needs a wider margin to the die edge than the default.
ifneq ($(HARD_BLOCKS),)
export PDN_TCL             = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export CORE_MARGIN         = 3
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/place_blocks.tcl
endif

# Both parents have about as many port bits as the window, and most of them
# run to block pins on M4 to M7 at every track. The blocks obstruct M1 to M7,
# so M8 and M9 are opened to cross them, and the halos leave channels for
# the wires that fan in to the block edges.
ifneq ($(filter inr_egress_port inr_egress,$(DESIGN_NAME)),)
export IO_PLACER_H       = M4 M6
export IO_PLACER_V       = M5 M7
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION  = 30
export MACRO_PLACE_HALO  = 8 8
export MAX_ROUTING_LAYER = M9
endif
