export PLATFORM        = asap7
export DESIGN_NAME     ?= sol_llc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# source tree holding rtl/, normally this checkout
SOL_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
SOL_SRC     ?= $(abspath $(SOL_SYN_DIR)/..)

# package sizes given as defines, the package defaults (full size) when empty
SOL_SIZES ?=

# synthesis file list with the nested list expanded in place
SOL_FILE_LIST := $(shell cd $(SOL_SRC) && awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' rtl/sol_llc.f | grep -v '^+')

export VERILOG_FILES        = $(addprefix $(SOL_SRC)/,$(SOL_FILE_LIST))
ifeq ($(DESIGN_NAME),sol_pnr_slice)
  VERILOG_FILES += $(SOL_SYN_DIR)/sol_pnr_slice.sv
endif
export VERILOG_INCLUDE_DIRS = $(SOL_SRC)/rtl
export VERILOG_DEFINES      = $(addprefix -D,$(SOL_SIZES))
export SDC_FILE             = $(SOL_SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Modules are mapped one by one, which takes a slice through synthesis in about 50
# minutes instead of two and a half hours flat, and gives area by block.
export SYNTH_HIERARCHICAL = 1

# the tracker line buffer is a flop array on purpose (three writers and two
# readers a cycle), and Yosys still infers it as a memory of 32,768 bits
export SYNTH_MEMORY_MAX_BITS = 32768

# the platform adder map places half adders from the dont-use list
export ADDER_MAP_FILE :=

# macros the RAM wrappers can place
SOL_MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(SOL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SOL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2

# per-corner slack and unrouted nets of the final layout for make pnr-report
export POST_FINAL_REPORT_TCL = $(SOL_SYN_DIR)/pnr_signoff.tcl

# layout
SOL_UTILIZATION = 40

# Units with more pins than the die edge of 40% holds are laid out less dense, at a
# utilization that gives the perimeter the pin placer asks for with some margin.
SOL_UTILIZATION_sol_tagpipe_decide_move   = 12
SOL_UTILIZATION_sol_tagpipe_decide_notice = 15
SOL_UTILIZATION_sol_tagpipe_decide_read   = 16
SOL_UTILIZATION_sol_ingress_reqxbar       = 15

export CORE_UTILIZATION = $(or $(SOL_UTILIZATION_$(DESIGN_NAME)),$(SOL_UTILIZATION))

# The lookup and the move decision have no registers and sit between registers of the
# tag pipeline, so their ports take the delays of that place (make pnr-budget) instead
# of the 30% budget.
SOL_PORT_DELAYS_sol_tagpipe_lookup      = $(SOL_SYN_DIR)/sol_tagpipe_lookup.sdc
SOL_PORT_DELAYS_sol_tagpipe_decide_move = $(SOL_SYN_DIR)/sol_tagpipe_decide_move.sdc

export SOL_PORT_DELAYS = $(SOL_PORT_DELAYS_$(DESIGN_NAME))

# A small unit with wide ports has more pins than its die edge holds at the default
# spacing of two tracks, so pins may sit on every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Timing repair works on the worst 5% of failing endpoints and skips the last gasp,
# because a full pass over a slice takes hours on a shared machine.
export TNS_END_PERCENT = 5
export SKIP_LAST_GASP  = 1
