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
# inr_ingress_release, and inr_egress as inr_egress_window, inr_egress_pack,
# inr_egress_ctx, inr_egress_pending and inr_egress_done_queue, each from a
# list of its own. The logic of inr_egress and inr_egress_port around these
# submodules is not laid out.
# inr_xbar is laid out as inr_xbar_slice, whose default width is that of each
# of its five equal slices. inr_xbar only wires the slices together.

# ==============================================================================
# Register-file macros behind inr_ram_1r1w
# ==============================================================================

export ADDITIONAL_LEFS = $(foreach macro,128x64 64x64 32x46,$(PLATFORM_DIR)/lef/fakeregfile_$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,128x64 64x64 32x46,$(PLATFORM_DIR)/lib/NLDM/fakeregfile_$(macro).lib)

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

# The area script maps inr_xbar to the same slack within 6 ps in half the
# time of the speed script, which spent 2 h 6 min on the full design
export ABC_AREA           = 1
export ADDER_MAP_FILE     =

# ==============================================================================
# Corners
# ==============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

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
