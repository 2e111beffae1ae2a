# Tornio-CE OpenROAD flow configuration for ASAP7

TCE_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)
TCE_SYN_DIR := $(TCE_ROOT)/syn

# Build and top
TCE_BUILD ?= default
TCE_TOP ?= tce_top
export TCE_BUILD TCE_TOP

# Shared package and primitives, needed by every unit on its own
TCE_PRIMITIVES := tce_est_rule_pkg tce_pkg tce_fifo tce_skid tce_flush_generation tce_ram_sp tce_ram_sp_macro tce_ram_sp_tile \
  tce_ram_1r1w tce_ram_1r1w_macro tce_ram_1r1w_tile tce_secded_enc tce_secded_dec \
  tce_reset_sync tce_phase_trig tce_eq_sine

# Files of other units that a unit reads when it is synthesized alone
TCE_NEEDS_tce_fsmooth := $(wildcard $(TCE_ROOT)/rtl/tce_dft*.sv)
TCE_NEEDS_tce_report := $(TCE_ROOT)/rtl/tce_stats_pkg.sv
TCE_NEEDS_tce_finterp := $(TCE_ROOT)/rtl/tce_stats_pkg.sv
TCE_NEEDS_tce_solve_engine := $(wildcard $(TCE_ROOT)/rtl/tce_solve_*.sv)

# Read the design from the build's file list, or a unit from its own files
ifeq ($(TCE_TOP),tce_top)
  TCE_FILES := $(addprefix $(TCE_ROOT)/,$(shell grep -E '^rtl/.*\.sv$$' $(TCE_ROOT)/rtl/tce_common.f)) \
    $(addprefix $(TCE_ROOT)/,$(TCE_EXTRA_FILES))
else
  TCE_FILES := $(sort $(addprefix $(TCE_ROOT)/rtl/,$(addsuffix .sv,$(TCE_PRIMITIVES))) \
    $(wildcard $(TCE_ROOT)/rtl/$(TCE_TOP).sv $(TCE_ROOT)/rtl/$(TCE_TOP)_*.sv) \
    $(TCE_NEEDS_$(TCE_TOP)) $(addprefix $(TCE_ROOT)/,$(TCE_EXTRA_FILES)))
endif
TCE_DEFINES := $(patsubst +define+%,-D%,$(shell grep -E '^\+define\+' $(TCE_ROOT)/rtl/tce_$(TCE_BUILD).f))

export PLATFORM = asap7
export DESIGN_NAME = $(TCE_TOP)
export DESIGN_NICKNAME = $(TCE_TOP)_$(TCE_BUILD)
export VERILOG_FILES = $(TCE_FILES)
export VERILOG_DEFINES = $(TCE_DEFINES)
export SDC_FILE = $(TCE_SYN_DIR)/constraint.sdc

# A unit alone is synthesized hierarchically. The whole block is flattened
# except its units, which are kept as modules of their own so that each is
# optimized alone, because the stock script applies SYNTH_ARGS only in flat
# mode and SHARE must be skipped: it did not finish in 30 minutes on units
# with wide context multiplexers.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS ?= -noabc -noshare
export SYNTH_MINIMUM_KEEP_SIZE ?= 1000

# Units kept whole in a run of tce_top, named as the front end names each instance
TCE_UNITS := job dma ras ingress ring ls finterp fsmooth stats solve eq
ifeq ($(TCE_TOP),tce_top)
  export SYNTH_HIERARCHICAL ?= 0
  export SYNTH_KEEP_MODULES = $(foreach unit,$(TCE_UNITS),tce_$(unit)$$tce_top.u_$(unit))
else
  export SYNTH_HIERARCHICAL ?= 1
endif
export ADDER_MAP_FILE :=

# Map repeated modules once. The front end builds a module for every
# instance, so the copies are merged into one before synthesis. This is only
# valid for modules whose instances all get the same parameters: the solver
# engines, the four DFT engines, the twiddle generator and the ramp rotation
# of tce_fsmooth_collect.
export TCE_MERGE_MODULES ?= tce_solve_engine tce_dft tce_dft_twiddle tce_fsmooth_rotate
export SYNTH_CANONICALIZE_TCL = $(TCE_SYN_DIR)/merge_copies.tcl

# RAM macros instantiated by the RAM wrappers
TCE_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_128x64 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(TCE_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TCE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for optimization, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Repair hold with a margin, because the extracted parasitics after routing
# can take a few picoseconds from a path that was repaired to zero
export HOLD_SLACK_MARGIN ?= 8

# A unit laid out alone has its internal buses as pins. Place them on two
# layers each way, because M4 and M5 alone hold too few at a unit's die size.
ifneq ($(TCE_TOP),tce_top)
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
endif
